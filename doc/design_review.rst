Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and
reported faults they could show. A second reading of the plan against the
requirements added cases R1 to R6. Each row gives the failing case, its
severity, the change made, and the test or run that covers it. Top-level
tests are named as in ``dv/tests/*.list``, unit testbenches by their make
target (``power`` runs under ``make test-unit-power``) and proofs as jobs of
``make formal``. A row says so where a case has no covering test.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A power-down of CL3 and CL3_MEM together where CL3 denies. Restoring
       only CL3's target would leave CL3 on under an off parent, so CL3_MEM
       waits for ever and every later request fails the parent check. A deny
       during a hot shutdown would stop the shutdown.
     - high
     - A deny keeps the accepted target and the power-down is retried after
       DENY_BACKOFF. Hot shutdown and warm reset retry at once and force the
       handshake after LPI_TIMEOUT.
     - top-level test ``review_1_deny_in_pair``; unit testbench ``power``
       (deny, backoff, forced deny in hot shutdown)
   * - 2
     - A watchdog warm reset while a device hangs. The warm-reset quiesce of
       HOST's traffic never completes, so the reset never asserts.
     - high
     - The warm-reset quiesce retries denies and forces after LPI_TIMEOUT,
       logged in LPI_FORCED.
     - top-level test ``review_2_wdog_hung_device``; unit testbench ``lpi``
       (forced stop of a device that never accepts)
   * - 3
     - An OTP power-down list of {BOOTROM}, {MEMCTL} or {MGMT}. A boot target
       of "all except the list" is invalid and would be dropped whole, or
       would boot MGMT without its ROM.
     - high
     - Boot powers every domain on, then submits the list as an ordinary
       power-down request once MGMT is released. An invalid list only sets
       PD_ERR with the boot source.
     - top-level tests ``review_3_otp_bootrom``, ``boot_otp_invalid`` and
       ``boot_otp_list``. The OFF exit takes the same path (ALL_ON, then the
       pre-entry targets as a power-down request after MGMT is released),
       checked by ``mode_off_wake_pin``, ``mode_off_wake_host`` and
       ``mode_off_wake_timer`` with CL6, CL7 and CL7_MEM off before the entry,
       and by ``test_off`` of unit testbench ``aon``. ``mode_off_bootrom_off``
       enters OFF with BOOTROM powered down and checks that BOOTROM leaves
       reset before MGMT and goes down again only after MGMT is released.
   * - 4
     - RST_REQ = WARM moves HOST_PIPE and the cluster clocks to the boot
       clock, so the PCIe link drops and CLK_CFG no longer describes the
       clocks.
     - high
     - A warm reset touches neither the clock generator nor DVFS. Only a cold
       reset returns the clocks to their boot settings.
     - top-level test ``rst_sw_warm``; unit testbench ``rst`` (core reset and
       clocks untouched). HOST clock gaps under a warm reset are not measured.
   * - 5
     - CLK_CFG[NOC] = {PLL2, 3} and then OPP_REQ[NOC]. A slice on another
       rail's PLL would run at that rail's frequency on the wrong voltage, or
       stop when the compute pair retires its PLL.
     - high
     - A slice selects only RO, REF or its own rail's PLL. Other selects are
       refused with PSLVERR. DVFS parks or moves every slice on the PLL it
       changes.
     - top-level tests ``review_5_noc_relock_parked`` and ``clock_cross_rail_refused``
   * - 6
     - An OPP raise with every meter enabled. The disabled spare PLL reads
       zero and the moved clusters read out of range, so they fail over to
       the RO and stay there.
     - high
     - Meters of sources and clocks that are disabled, relocking, parked or
       mid-switch are masked until two windows after the change. PLL limits
       come with the OPP entry.
     - top-level test ``review_6_meters_no_false_fail``
   * - 7
     - Power-up overhead through the planned handshakes is about 57 cycles
       for a domain on the reference, over the 48-cycle budget.
     - high
     - Slice handshakes are synchronized on the undivided source and
       aligned to the divider. The budget is measured with the domain clocks
       on their PLL and on the reference.
     - top-level test ``review_7_powerup_overhead`` (PLL and reference) and the
       ``tgt_ovh_*`` tests
   * - 8
     - Power-down overhead is about 35 cycles for a reference-clocked domain,
       over the 32-cycle budget.
     - high
     - The gate closes from the device's accept in the slice's own clock,
       overlapping the report to sys_clk.
     - top-level test ``review_8_powerdown_overhead`` and the reference points
       of the ``tgt_ovh_*`` tests, met since the fixes of rows C5 and P1
   * - 9
     - Critical sample to throttle through a divider reload takes about 24
       cycles at divide-by-16, over the 16-cycle budget.
     - high
     - Filter update and trip compare in two stages. The throttle swallows
       pulses at the slice gate instead of reloading the divider.
     - top-level tests ``review_9_throttle_div16``,
       ``therm_crit_throttle_opp0``, ``therm_crit_throttle_opp7``,
       ``tgt_crit_opp0_div*`` and ``tgt_crit_opp7_div*``, met since the fix of
       row C7
   * - 10
     - A PLL stops for one window and resumes. An asynchronous clear of the
       old mux side lands inside a high phase and leaves a narrow pulse. A
       slow but live RO/32 can exceed a short timeout.
     - medium
     - The clear passes a latch open only while the old clock is low, with a
       second timeout for a clock stuck high. The timeout exceeds three
       periods of the slowest legal source.
     - top-level tests ``review_10_pll_pause_no_narrow_pulse`` and
       ``clock_mux_stopped_source``; proof job ``clk/clk_pulse.sby:prove`` (mux
       and divider at two sources, unbounded)
   * - 11
     - Strict level priority lets firmware starve a waiting cluster. Lowering
       RUSH_LIMIT while four domains ramp breaks the budget check at once.
     - medium
     - Tokens are granted in arrival order, with level and index only as the
       tie-break. A lowered limit applies to new grants only.
     - top-level test ``review_11_rush_lower``; proof job
       ``power/pd_budget.sby:prove`` (RUSH_LIMIT free)
   * - R1
     - Retention restore while the domain reset is still held clears the
       restored state. Letting restore override reset would load never-saved
       latches at first boot.
     - high
     - The domain leaves isolation with its clocks running under reset, the
       reset is released, and only then is the restore pulsed with the clocks
       gated. No restore is issued without a valid save.
     - top-level test ``review2_1_retention`` and the ``tgt_ovh_*_ret`` tests;
       unit testbench ``power``
   * - R2
     - A NOC or SOC operating-point change parks the DDR PHY and PCIe PIPE
       clocks on the reference and returns them at a new PLL frequency under
       live traffic.
     - high
     - PLL3 stays at 450 MHz in every SOC operating point, so a SOC change moves only the voltage. A relock of PLL2 or PLL3 is refused with DVFS_ERR.REFUSED while MEMCTL_PHY, HOST_PIPE or UART runs on it. DDR self-refresh coordination remains later work.
     - top-level tests ``clock_soc_opp_fixed_rate`` and
       ``dvfs_noc_relock_memctl``; unit testbench ``dvfs`` (refusal, then
       acceptance with MEMCTL_PHY gated)
   * - R3
     - A cluster SRAM whose switch never acks leaves its cluster waiting in
       WTGOOD, and the release chain waits for it, so MGMT is never released.
     - high
     - While a parent is in FAULT its descendants are held in OFF with
       PD_ERR.dep and the release chain skips them. They start again when the
       parent is retried.
     - top-level test ``review2_3_cl3mem_no_ack``; unit testbench ``rst`` (CL3
       held off, MGMT released last)
   * - R4
     - A watchdog warm reset in IDLE with MGMT clock-stopped. The mode stays
       IDLE and the MGMT clock stays gated, so the CPU cannot leave reset.
     - high
     - A warm reset returns the system mode to ACTIVE, and the release chain
       waits for the clocks of each powered domain to run.
     - top-level tests ``review2_4_wdog_in_idle`` and ``mode_wdog_in_idle``
   * - R5
     - The reference stops while a slice runs on it. The meters and the mux
       timeout both count on the reference, so nothing moves the slice.
     - high
     - Reference loss is detected by a counter on the pre-divided RO, which
       fails the reference over, and the dead-source timeout of a reference
       leg is counted on the RO.
     - top-level test ``clock_ref_loss_dma``; unit testbench ``clkmon`` (REF
       loss detected on the RO)
   * - R6
     - Power-up and power-down overheads exceed 48 and 32 cycles on slow or
       divided domain clocks, since the device's Q-Channel exit and the gate
       alignment run on the divided clock.
     - high
     - NORMAL is reported when the Q-Channel exit is requested, the reset
       release of a single domain uses a short extender, and a clock stop
       ends the divided period early on a source edge.
     - top-level test ``review2_6_overhead_div64`` and the ``tgt_ovh_*`` tests
       (dividers 1 to 64 on the PLL, the reference and the RO); unit testbench
       ``pdbench``. The power-down is timed once the exits of the power-up
       before it have ended (row I6).

Code review of the clock and reset path
---------------------------------------

A code review of the clock and reset path, and of the DVFS, monitor and
register changes that followed it, found the faults below. Each was fixed
at its cause and has the test named in the last column.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - PLL3 stops under SYS, the reference stops with SYS parked on it, or
       the RO stops during boot. SYS's sequencer runs on sys_clk and stops
       with it, so the whole PRCM is dead until an always-on reset.
     - high
     - SYS is sequenced on the reference, or on the pre-divided RO while the
       reference is lost. Its target crosses by handshake, and a
       stopped-source watch fails SYS over. The resume bounds are stated in
       the specification.
     - ``sys_loss`` of unit testbench ``clkgen`` (three cases, pulse checker
       on); top-level tests ``rob_pll3_stop_sys``, ``rob_ref_stop_sys`` and
       ``rob_ro_stop_boot``
   * - C2
     - Random start: the mux-leg gate latches and SYS's sequencer are not
       reset while their clocks do not run, so sys_clk never starts.
     - high
     - A leg's clock is held low in reset, and SYS no longer needs its own
       output to leave reset.
     - unit testbench ``clkgen`` from two-state random starts, seeds 1 to 8,
       run by hand; in CI the random-start set (``boot_blank``,
       ``clock_boot_ro32``, ``clock_noc_pll2_div3``)
   * - C3
     - The mux leg kill, the clock ORs and the leg clear are bare gates on
       clock and reset nets, and a clear of a live source reaches the gate
       latch near a rising edge.
     - medium
     - ``shp_clk_and``, ``shp_clk_or`` and ``shp_rst_comb`` wrappers, and the
       gate enable taken from the falling-edge copy of the leg.
     - unit testbench ``cells``; ``GateEnableWhileLow_A`` in
       ``shp_clk_glitchfree_mux``; ``review_10_pll_pause_no_narrow_pulse``,
       ``clock_mux_stopped_source``
   * - C4
     - A PLL divided by 64: the reset release waits for two divided edges,
       85 cycles of power-up overhead against 48.
     - high
     - The 32 reset synchronizers run on each slice's undivided clock and
       release only on an edge that is not a divided rising edge
       (``slice_clk_o``, ``rst_safe_o``).
     - unit testbench ``clkdiv``; ``test_retention_order`` of ``clkgen``;
       ``review2_6_overhead_div64``
   * - C5
     - Power-down with the domain clocks on the reference: 35 cycles
       against 32, because the gate closes one source period after the stop
       is synchronized and is reported one period later.
     - high
     - Gate enable on the falling edge of the undivided clock, gated flag on
       the next edge.
     - ``review_8_powerdown_overhead``; the reference points of the
       ``tgt_ovh_*`` tests
   * - C6
     - A switch with a new divider to a stopped PLL is abandoned, and the
       stale divider runs one period after the slice reads idle.
     - medium
     - The slice reads back the synchronized divider value and stays busy
       until both values equal the target.
     - ``test_abandon_phases`` (24 phases) and the "abandoned twice" case of
       unit testbench ``clkgen``
   * - C7
     - The throttle is decided at the divided falling edge, up to 1.5 divided
       periods late.
     - high
     - The swallow decision is taken in the source cycle before each divided
       rising edge, and the first thermal stage raises the throttle from an
       in-range raw sample.
     - throttle sweep of unit testbench ``clkdiv``; unit testbench ``therm``;
       ``review_9_throttle_div16``
   * - C8
     - A retention restore after a gated reset release: a clock run under
       reset that is stopped at once, or a restart under the throttle, gives
       no pulse, and the restore needed a second stop and restart.
     - medium
     - The clock run under reset is done during WTGOOD, the release and the
       restore pulse run gated, and a stop leaves the throttle pattern on a
       passed pulse, so there is one restart.
     - ``test_short_run`` of ``clkdiv``; ``test_retention_order`` of
       ``clkgen``; unit testbench ``power``; ``review2_1_retention``
   * - C9
     - CL3 powered up alone: fabric and core resets leave in the same cycle,
       so the core, a bus master, runs before the fabric is out of reset.
     - high
     - A domain powered up alone releases in stage order, the core more than
       RST_STAGE_CYCLES after the fabric.
     - unit testbench ``rst`` (lone cluster at dividers 1, 2, 3, 7, 64) and
       ``pdbench``; top-level test ``rob_cluster_core_after_fabric``
   * - C10
     - A watchdog or debug pulse shorter than two ref_clk cycles falls
       between samples of the synchronizer and is lost.
     - high
     - The pin sets a catch flop asynchronously (``shp_pulse_catch``), which
       is cleared in ref_clk once it has been seen with the pin low.
     - unit testbench ``rst`` (0.3, 0.6, 1.5 and 4 ns pulses, a held level
       counts once); top-level tests ``rob_wdog_short_pulse`` and
       ``rob_dbg_short_pulse``
   * - C11
     - A domain's target turns off during a group power-up, or a member never
       gets a token: the release chain waits for ever and MGMT is never
       released.
     - high
     - Members whose target is off are skipped. The wait times out after
       16,383 cycles with no rush token held, reports PD_ERR.CHAIN with the
       domain, and the chain goes on.
     - unit testbench ``rst`` (PERIPH off mid-ramp skipped, a stuck DMA gives
       one error, MGMT released); top-level tests ``rob_chain_target_off`` and
       ``rob_chain_wait_timeout``
   * - C12
     - A domain controller's deny or switch-ack timeout is logged with the
       SRC of an unrelated scheduler event, and a chain stall is not logged.
     - medium
     - The scheduler gives the source per domain, and the register block
       writes PD_ERR.SRC and DOMAIN from it, with PD_ERR.CHAIN for the chain.
     - unit testbench ``power`` (sources per domain); ``test_events`` of
       ``regs``; top-level test ``rob_pd_err_src``
   * - C13
     - A NOC or SOC slice never reports parked or returned, or a COMPUTE slice
       never leaves the old PLL: DVFS waits for ever and every later OPP
       request is lost.
     - high
     - A 10 microsecond timeout on each slice wait, with DVFS_ERR
       SWITCH_TIMEOUT and the rail left at a voltage never below what its
       clocks need.
     - ``test_park_timeout``, ``test_move_timeout`` and ``test_return_timeout``
       of unit testbench ``dvfs``; top-level test ``rob_dvfs_switch_timeout``
   * - C14
     - The RO at 1.5 GHz with MON_WINDOW 5000 counts 75,000 edges, which
       wraps to 9,464 inside wide limits, so a far too fast clock passes.
     - medium
     - The count saturates at 0xFFFF and a saturated count is out of range.
       A MON_WINDOW above the limit of its meter is refused with PSLVERR.
     - ``test_saturation`` of ``clkmon``; ``test_mon_window_limit`` of
       ``regs``; top-level tests ``rob_meter_saturated`` and
       ``rob_meter_window_too_long``
   * - C15
     - RST_STAGE_CYCLES is written on ref_clk and read by the release chain
       on sys_clk without a synchronizer (found by timing the design).
     - medium
     - The value crosses through a synchronizer and is taken once two
       samples agree.
     - unit testbench ``rst``; ``make synth`` no longer reports the path

System modes
------------

The system modes, their wake sources and the DVFS park for system OFF are
later work that changes the architecture, so they had the same kind of
review against the requirements and the specification. The rows below
are the faults found while designing them and in that review, each fixed
and covered by the test named.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - A crit while the system is in IDLE. A domain controller starts a
       power-down only with its Q-Channel running, so the hot shutdown
       never completes.
     - high
     - The mode FSM runs the IDLE exit, or holds the idle request until
       every set domain has been taken, before the hot path.
     - the "crit in IDLE" case and ``test_crit_in_idle_mute`` of unit testbench
       ``aon``; ``test_hot_from_forced_stop`` of ``power``; top-level test
       ``mode_crit_in_idle``
   * - M2
     - The IDLE exit drops QREQn while the device clock is still gated, so
       the device cannot answer the Q-Channel exit.
     - high
     - The clocks stop only after the idle acknowledge, and the Q-Channel
       exit starts only after the clocks report running.
     - idle cases of unit testbench ``aon`` with slow gates and the protocol
       monitor
   * - M3
     - A wake during OFF entry after MGMT's POWEROFF. A direct restore of the
       targets reboots MGMT without BOOTROM when BOOTROM was off.
     - high
     - An aborted OFF entry returns like an OFF exit: every domain on, then
       the pre-entry targets as a power-down request after MGMT is released.
     - ``test_off_wake`` phases 1 and 2 of unit testbench ``aon``; top-level
       tests ``mode_off_wake_at_poweroff`` and ``mode_off_wake_after_poweroff``
       (return through the OFF exit path, with BOOTROM on before the entry)
   * - M4
     - A crit in OFF: leaving the park in the hot path restarts the PLLs.
     - low
     - The hot path keeps a park that is already raised.
     - ``test_crit_in_off`` of unit testbench ``aon``
   * - M5
     - A domain that is NORMAL with its target off joins the IDLE set and
       powers down in IDLE. The wake then waits for ever for its clocks, and
       a crit has no way out of that state.
     - high
     - The set is IDLE_MASK and NORMAL and target on, a set domain that has
       left NORMAL counts as done, and the wait has a hot exit.
     - ``test_idle_set_leaves`` of unit testbench ``aon``
   * - M6
     - A wake in the first cycle of a SLEEP or OFF entry is recorded in
       WAKE_CAUSE but never aborts, so the chip sleeps.
     - high
     - That cycle checks the abort cause too.
     - ``test_entry_wake_sweep`` of unit testbench ``aon`` (wake at 31 offsets)
   * - M7
     - IDLE gates MEMCTL_PHY, so OPP_REQ[NOC] relocks PLL2 under a retained
       DDR controller.
     - high
     - A NOC or SOC relock is refused while a fixed-rate clock on the PLL
       belongs to a powered domain, gated or not.
     - ``test_noc_refused`` of unit testbench ``dvfs``
   * - M8
     - RUSH_LIMIT 0 (a legal value) stops every grant, so an OFF or SLEEP
       exit never ends and only a cold reset recovers.
     - high
     - Boot and mode power-ups are granted one at a time at RUSH_LIMIT 0.
     - ``test_zero_limit`` of unit testbench ``power``; proof job
       ``power/pd_budget.sby:prove``
   * - M9
     - PD_REQ_CLR of a SLEEP_MASK domain during the SLEEP entry unwinds it,
       and the entry then waits for ever.
     - medium
     - Firmware power requests are refused with PD_ERR.STATE while a mode
       change runs.
     - ``test_mode_busy`` of unit testbench ``power``; ``test_sleep`` of
       ``aon``
   * - M10
     - The OFF park drops SOC to its OPP 0 code while SYS runs on the
       reference, which that code need not support.
     - medium
     - Each rail parks at the code of the lowest entry that runs at the
       reference rate or faster.
     - ``test_off_park_code`` of unit testbench ``dvfs``
   * - M11
     - An OFF exit on a rail whose PLL was off at entry skips the return
       step, so a slice the entry parked stays on the reference.
     - low
     - The exit returns every slice that entry parked.
     - ``test_off_exit_without_pll`` of unit testbench ``dvfs``
   * - M12
     - A crit in IDLE, then the thermal cold boot. The IDLE entry left the
       ref_clk toggle of the SYS_MODE event crossing at 1, the cold reset
       cleared only its sys_clk side, and the core release raised a SYS_MODE
       event that no transition had made.
     - low
     - The sys_clk side of the crossing is reset with the always-on side.
     - the hot and cold-reset cases of unit testbench ``aon``
       (``thermal_cold_boot`` checks that no event follows the cold reset)

Integration
-----------

Merging the units and running them together found the faults below.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - I1
     - A mux leg cleared while its source is stopped low keeps its gate open
       through the falling-edge copy of its enable. The source resumes just
       before the kill, and the kill cuts its first pulse.
     - high
     - The gate enable is the synchronizer output and its falling-edge copy
       together, so a clear closes the gate at once.
     - proof job ``clk/clk_pulse.sby:prove`` (unbounded); ``test_kill_resume``
       of unit testbench ``clkgen``
   * - I2
     - A forced stop from Q_CONTINUE drops QREQn while QDENY is high. If the
       force is withdrawn without a reset, the stale QDENY reads as a second
       deny and QREQn rises in the device's Q_REQUEST.
     - medium
     - QREQn keeps its value on a forced stop, and a withdrawn force returns
       to the wait it left.
     - proof job ``lpi/lpi_order.sby:prove``; unit testbench ``lpi``
   * - I3
     - A warm reset while a domain's slice clock has stopped. Its reset never
       reports its release, so the release chain waits in its settle step for
       ever and MGMT is never released.
     - high
     - The settle step times out like the wait step, reports PD_ERR.CHAIN
       with the domain, and the chain goes on.
     - top-level test ``rob_chain_stall_timeout``
   * - I4
     - A random start with a reset net that starts at 0. Flops on clocks that
       have not yet run keep their start values (a released functional reset
       while isolated, PREADY high in reset, SYS booting on the reference, a
       stopped PLL leg blocking the RO leg).
     - high in simulation
     - The testbench releases POR before asserting it, the assertions wait
       for their reset, the reset synchronizers give every flop behind them
       an edge in simulation, and leg flags and handshake requests read 0 in
       reset. Silicon resets on the level and is not changed by these.
     - the random-start set of ``make test`` (nine tests, Verilator seeds 1 and
       2, simulator seeds 3 and 4, all four in both under ``make test-full``).
       The simulator runs of seed 4 stop before POR and are known issues.
   * - I5
     - The thermal-throttle figure of one seed changed from run to run,
       because the test and the models passed APB requests and sensor codes
       with blocking writes at the same clock edge.
     - medium (testbench)
     - Hand-offs by nonblocking assignment and a completion count.
     - ``review_9_throttle_div16``, repeated runs of one seed
   * - I6
     - A power-down requested soon after a power-up, with the device on a
       slow divided clock. NORMAL does not wait for the device to finish its
       Q-Channel and P-Channel exits, so the power-down waits one or two
       device periods for them (593 cycles at the reference divided by 64),
       and the target matrix counted that wait as overhead. The clock stop
       itself costs about 17 cycles at every divider and phase.
     - medium (measurement)
     - The matrix times a power-down with nothing else pending, once the
       devices have finished the exits of the power-up before it.
     - the ``tgt_ovh_*`` tests; ``test_stop_phase`` of ``clkdiv`` (stop cost at
       every phase of dividers 7 and 64)
   * - I7
     - A core reset (cold reset or watchdog made cold) after an odd number of
       firmware clears of the REF-loss flag, with the reference lost again.
       The cold reset cleared only the sys_clk toggle of the clear crossing,
       and the RO side took the difference as a new clear, so the flag
       dropped without a write.
     - medium
     - The sys_clk side of the clear crossing is reset with the RO side.
     - ``test_ref_loss_core_reset`` of unit testbench ``clkmon``
   * - I8
     - ``boot_blank`` from a Verilator random start (seeds 2 and 8) reports 7
       and 6 domains ramping at boot. Every excess ramp start is a trickle
       enable that the random start state raises at time 0, before POR is
       first asserted. From POR on, at most 4 domains ramp in every seed from
       1 to 12.
     - low (testbench)
     - None in the design. The testbench's ramp maximum is updated only while
       the ramp check is enabled, as its per-start check and the budget
       assertion already were, and it counts the starting domain.
     - ``boot_blank`` in the Verilator random-start set, seeds 1 and 2 in CI, 3
       and 4 under ``make test-full``, and 2 and 8 run by hand
   * - I9
     - The RO at 1.5 GHz: one reset synchronizer drives the set and clear
       pins of every pre-divider flop on one net. Reset recovery misses the
       667 ps period by 110 ps, so the flops could leave reset on different
       RO edges.
     - medium
     - Seven reset groups, each released by a one-flop release stage fed
       from the synchronizer. The stages' input is timed as recovery, so
       every group leaves reset on the same edge.
     - ``make synth`` (ro_clk slack 10 ps in release 1.2); unit testbenches
       ``cells`` and ``clkgen``; ``clock_boot_ro32`` and ``boot_blank`` in the
       random-start set
   * - I10
     - With the reset fixed, the pre-divider's reload flag (about 25 loads)
       misses the RO period by 36 ps, and its value check feeding the take
       stage's subtractions by 8 ps.
     - medium
     - Three copies of the reload flag and two of the check, one per reset
       group. The derived limits load from the candidate under an enable.
     - ``make synth``; copy-agreement assertions in unit testbench ``clkgen``
   * - I11
     - Races where a register-derived clock feeds logic that reads registers
       on the same edge were argued only in RTL comments, so a new race
       would pass unnoticed.
     - low
     - A waiver file with a reason per warning. The synthesis lint and the
       synthesis run fail on any race warning without one.
     - ``make elab``, ``make synth``

Synthesis review
----------------

A review of the synthesis results, of the conditions that synthesis times
and of the timing of mode and power requests found the faults below.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - An OTP boot divider or RO_DIV of 1 to 3 on an untrimmed RO (up to
       1.5 GHz) runs the pre-divided RO, and SYS through its sequencer while
       the reference is lost, at up to 1.5 GHz. Synthesis times that clock at
       375 MHz (RO/4), so every slice on the RO and the SYS sequencer run
       outside their timed conditions.
     - high
     - The always-on controller refuses an RO_DIV below 4 (PSLVERR) and
       takes a boot divider below 4 as invalid (divider 4, DIV_INVALID), for
       any trim. Timing the RO path at 1.5 GHz was not an option, because
       the slices and the sequencer behind it are built for 450 MHz.
     - unit testbench ``aon`` (RO_DIV 1 to 3 refused and 4 taken, boot dividers
       1 to 4); ``make synth`` (pre-divided RO at 375 MHz)
   * - S2
     - SYS_MODE = IDLE, then PD_REQ_SET with its setup phase in the next
       cycle. The write is acknowledged one ``ref_clk`` cycle before the
       mode FSM leaves ACTIVE, so the busy level reaches ``sys_clk`` about
       one ``ref_clk`` cycle after the acknowledge. At 450 MHz the scheduler
       can take the power request first, and the entry's snapshot may or
       may not see it.
     - medium
     - The busy level rises with the acknowledge of an accepted entry write,
       and shp_regs holds the refusal from that acknowledge until the level
       is seen or a SYS_MODE event arrives. The outcome no longer depends on
       the number of idle cycles.
     - ``test_mode_requests`` of unit testbench ``regs`` (offsets 0 to 4, busy
       level 0 to 8 cycles late or never seen, refused writes, ACTIVE in
       ACTIVE, the first request after the exit); unit testbench ``aon`` (busy
       up in the cycle after every accepted entry write)
   * - S3
     - Synthesis reported 64 races at clocks and gates fed from
       ``ref_clk_i`` (42 distinct places), listed only 20 and checked none,
       so a new race would pass unnoticed.
     - medium
     - Every distinct place is listed by linking the design once per file,
       with the other files moved down, and each has a waiver line with its
       reason. ``make synth`` fails on a place without one and on a race in
       a file that neither the log nor the waivers name.
     - ``make synth``
   * - S4
     - 25 of the places are registers on the SYS sequencer clock (switch
       control, stopped-source watch, the self-clocked slice's control, and
       the synchronizers, handshake and reset release on that clock). The
       clock is ``ref_clk_i`` through a leg of the sequencer mux, whose gate
       also takes the leg's request synchronizer, hold flop and reset
       release, all clocked by ``ref_clk_i``.
     - low
     - None needed. The synchronizer output reaches the gate enable after a
       rising edge while the gate's latch is closed, the hold flop moves on
       the falling edge while the clock is low, and the reset release rises
       while the enable is still 0, so none can start or cut a pulse.
     - ``make synth`` (waivers); unit testbench ``clkgen``; proof job
       ``clk/clk_pulse.sby:prove``
   * - S5
     - 16 of the places are registers on slice clocks that run on the
       reference (the divider, the output reset synchronizers, the meter
       counters) and one is the library clock gate. The slice's mux leg
       gate meets ``ref_clk_i`` with the leg's own flops and, for SYS, with
       the sequencer's clear and kill.
     - low
     - None needed. A clear drops the leg's enable, which the gate's latch
       takes only while the clock is low, and a kill acts only on a leg
       already cleared whose source has stopped or stayed high.
     - ``make synth`` (waivers); unit testbenches ``clkgen`` and ``clkdiv``;
       proof job ``clk/clk_pulse.sby:prove``

Code review of the clock generation
-----------------------------------

A second code review of the clock generation, the DVFS rail and the thermal
throttle found the cases below.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - A divider target moves from 2 to 5 and back to 2 within about two
       undivided periods. The slice reads the old 2 back, reads idle, and the
       divider then takes the 5 it had sampled twice and runs one stale
       period.
     - medium
     - The divider takes a value only after seven equal samples in its
       synchronizer, so a value that moves away and back is replaced there
       before it can be taken. This holds while four undivided periods
       exceed three ``sys_clk`` periods. Row K5 closes it at any ratio with
       a tag on each value, echoed by the divider, which needed no slice
       port.
     - ``test_change_back`` of unit testbench ``clkdiv`` (450 and 100 MHz
       sources, 24 phases, 1 to 18 cycles), which failed 12 of 168 and 14 of
       432 cases before the fix
   * - K2
     - A switch to a running PLL is abandoned before its leg reads up, or a
       loss flag comes for a source that still toggles out of range. The leg
       clear reaches the synchronizer and the gate latch asynchronously and
       can land just before a rising edge of that source.
     - medium
     - A clear is issued only on a leg whose source has read stopped. A leg
       that has not come up is left only once the dead-source timer, now
       also run for it, reaches its first timeout, and a live leg comes up
       and drains through its synchronizer as in a normal switch. Loss flags
       no longer clear a leg, because a source out of range still toggles.
       We chose the timer over a synchronizer drain for the stopped case
       because a stopped source cannot drain, and the kill timing is
       unchanged because a stopped leg stays on until the kill in both
       designs.
     - ``test_live_abandon`` of unit testbench ``clkgen`` (HOST from REF to a
       running PLL3 and back after 0 to 39 ``sys_clk`` cycles at 450 MHz),
       which cleared the live leg 10 times before the fix and none after;
       ``ClearOnlyStopped_A`` in ``shp_clk_glitchfree_mux`` (no clear meets a
       leg holding a request whose source toggled in the last 40 ns), which
       also fired in the random test before the fix; ``ClearOnlyTimedOut_A`` in
       ``shp_clk_switch_ctl``; proof job ``clk/clk_pulse.sby:prove``
   * - K3
     - The DVFS rail named its states ST_IDLE and so on while every other
       unit used CamelCase for local states (ModeActive, PStable).
     - low
     - The rail's states and OFF phases are CamelCase with the prefixes
       ``Dvfs`` and ``Off``. The naming rule is stated under Tables in the
       specification.
     - ``make lint``; unit testbench ``dvfs``
   * - K4
     - Crit sample to throttle applied, counted to the first cycle from
       which every COMPUTE rising edge follows the throttled pattern, had no
       check at the ports of the clock generator.
     - medium
     - None needed in the design. Only an edge within two undivided periods
       of ``throttle_i`` can escape the pattern, at every divider.
     - ``test_throttle_applied`` of unit testbench ``clkgen`` (dividers 1, 2,
       3, 7, 16 and 64, PLL at 450 and 100 MHz, 8 crit phases each, all 16
       COMPUTE clocks); figures ``throttle_applied_*`` of ``clkdiv``
   * - K5
     - With SYS on RO/32 and NOC on PLL2 at 450 MHz, CLK_CFG[NOC] moves the
       divider from 1 to 64 and back within one ``sys_clk`` cycle. The
       divider sees 64 for 14 undivided cycles and takes it, while the
       read-back of the synchronizer is still two ``sys_clk`` cycles behind.
       The status reads idle for the returned 1 for one cycle, and a period
       of 64 ends after it. The seven-sample rule of K1 holds only while four
       undivided periods exceed three ``sys_clk`` periods.
     - medium
     - Each divider value goes out with a tag that flips with every new
       value, and the sequencer holds both until the divider echoes them.
       Idle means the divider has echoed the target's value and tag, at any
       clock ratio. The seven-sample rule and the read-back of the
       synchronizer are removed, and the divider takes a value after two
       equal samples.
     - ``test_change_back`` of unit testbench ``clkgen``, which failed 9 of 96
       cases with SYS on RO/32 before the fix (1 to 64 at every phase, 2 to 33
       at one), and of ``clkdiv``; proof job ``clk/clk_pulse.sby:prove`` with
       the value and tag free

Layout
------

Laying out the whole design found the constraint cases below.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - The layout keeps the cell wrappers as modules, and its timer ignores
       a ``set_sense`` at a pin of a module. The source clocks then pass
       every slice mux, and each slice register is also timed against the
       six source clocks, which have no phase relation with one another.
     - medium
     - The layout constraints stop the source clocks again at the leaf cell
       that drives each mux output.
     - ``make pnr``
   * - L2
     - The layout names each instance of a kept module apart
       (``shp_rst_sync_u_...``), so the module-name filter of the reset
       synchronizer cut finds one of 70. The always-on reset into the RO
       pre-divider's synchronizer is then timed as a 5 ps recovery check
       between ref_clk and ro_clk, and repair would load that path with
       buffers.
     - medium
     - The layout constraints repeat the cut with a filter that takes the
       layout's names.
     - ``make pnr``

Power budgets
-------------

Timing the power-down and the lone-cluster power-up at every phase of the
slice source against sys_clk found the faults below.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - Power-down of CL3 on the reference divided by 2 with a retention
       save: 33 cycles against 32. After the slice closes its gate, the
       gated flag passed the slice's two-flop synchronizer, the slice status
       register and shp_clkgen's domain register before the controller could
       isolate, and the device's QACCEPTn leaves three reference periods
       (13 or 14 cycles) for the rest.
     - high
     - The domain handshake takes the gated flag straight from its
       synchronizer. The status register keeps it for firmware and the
       monitors.
     - ``tgt_ovh_cl3_ref_ret`` and the other ``tgt_ovh_*`` tests; unit
       testbench ``clkgen``
   * - P2
     - CL3 powered up alone on the reference divided by 2 without a restore:
       48 cycles at the worst phase. The clocks run during the release, so
       the fabric and the core synchronizers each wait up to a reference
       period for an edge that raises no divided edge, in series with the
       extender.
     - high
     - Every power-up gates the clocks again after their run under reset,
       within the power-good count. The fabric and the core leave on the
       closed gate at any edge, and the clocks restart once, at NORMAL.
     - unit testbench ``pdbench`` (39 at the worst phase without a restore);
       unit testbench ``power`` (every release gated, one restart, the restore
       before it); the ``tgt_ovh_*`` tests
   * - P3
     - The overhead bench reported 49 for CL3 on the reference divided by 2
       with a restore. Its slice model closed the gate only on an edge that
       raises no divided edge and kept the release enable low before a
       divided edge also while gated, unlike the divider. Each point ran at
       one phase, because the end of the sequence before fixes the phase of
       the next request.
     - medium (testbench)
     - The model closes the gate at the next edge and allows a release at
       any edge while gated, as the divider does. The source is moved
       against sys_clk before every request, and each point runs at 12
       phases.
     - unit testbench ``pdbench`` (41 at the worst phase with a restore)

Corner tests and cover points
-----------------------------

Corner tests written from the specification, a review of the cover points
that no run had hit, and the meet list under Verilator found the cases
below.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - Firmware leaves IDLE with an ACTIVE write and then writes IDLE again,
       and the acknowledge of the entry reaches ``sys_clk`` before the
       SYS_MODE event of the exit. The event of the earlier transition ends
       the hold of row S2, so a PD_REQ write that follows the entry is
       refused only if the busy level of the new entry has crossed before
       it is picked.
     - medium
     - A SYS_MODE event ends the hold only once the hold has lasted
       MODE_HOLD_MIN (8) ``sys_clk`` cycles. An earlier event is kept and
       ends it then. The busy level seen still ends it at once.
     - ``test_mode_requests`` of unit testbench ``regs`` (an event 0 to 2
       cycles after the acknowledge with the busy level 6 cycles late, which
       fails on the old hold); top-level test ``corner_mode_hold``
   * - T2
     - The refusal arm of OFF_REQ in the mode FSM can never run. The OFF
       request asks for every domain off from REQ_MODE, which passes the
       parent check and the SYSTEM_OFF row, and the only refusal, a hot
       shutdown, reaches the FSM no later than the answer and takes the hot
       path first. Its cover point could not be hit.
     - low
     - The arm is removed. ``OffRequestAccepted_A`` in shp_aon_mode, and
       ``OffNeverRefused_A`` in the mode cover bind, take its place.
     - the two assertions, in every top-level run with the cover binds. No test
       can reach the removed arm.
   * - T3
     - A single held-off report after a parent fault. Both held-off cover
       points read the pending bit of the report, which is already clear in
       the cycle the report is sent, so they missed a report with no second
       held child.
     - low (cover point)
     - ``shp_cover_sched.HeldOffReport_C`` and
       ``shp_pd_sched.HeldOffReported_C`` fire in the cycle the report is
       sent (``|held_send``).
     - ``corner_held_off`` (one held child), ``corner_held_off_shared``
       (two)
   * - T4
     - The DVFS rail's own ``Refused_C`` asked for an error event with
       every DVFS_ERR flag clear, which never happens, because a refused
       relock sets REFUSED.
     - low (cover point)
     - The point reads ``err_evt_o && err_o.refused``. The cover bind
       asserts ``ErrorHasFlag_A``.
     - ``dvfs_noc_relock_memctl`` (MEMCTL_PHY on PLL2/2, OPP_REQ[NOC] = 7
       refused)
   * - T5
     - The meet tests stopped advancing under Verilator. The APB master of
       the testbench waited for a request with an ``iff`` edge, and
       Verilator committed that process's nonblocking assignments only on
       such edges. The follow-on write runs with its request flag low, so
       PENABLE never rose and PREADY never came.
     - medium (testbench)
     - The master waits for a request on plain clock edges. The design is
       unchanged.
     - ``meet_idle``, ``meet_sleep``, ``meet_off``, ``meet_active`` and
       ``meet_refused`` under Verilator
   * - T6
     - A hot shutdown after a system OFF cycle fails the SOC rail's
       ``VregNeverBelowClock_A``. The OFF exit relocks PLL3 at the entry it
       returns to (code 65), and the warning of the trip lowers SOC to an
       entry with the same PLL configuration (code 55). That lower is a
       regulator step alone, as the specification states, but the check's
       record of the running clock's code still held 65.
     - low (assertion)
     - The design is unchanged. When a transition starts on an entry whose
       PLL configuration is the one running, the check's record takes that
       entry's code if it is lower.
     - ``corner_hot_after_off``, which fails on the old check

Adaptive voltage scaling
------------------------

Adaptive voltage scaling changes the architecture, so its plan had the same
review against the requirements and the released design before any RTL was
written. Each row was fixed in the plan and the specification, and each has
the test named in the last column.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - COMPUTE has settled at trim -4 and CL3 is powered up. The clearing
       step goes to 0, then CL0 to CL2 read above HI and the loop steps down
       again during the ramp. CL3 reaches RESET with the trim below 0 and
       waits there for ever, and a warm reset then stalls in the release
       chain.
     - high
     - From the start of a power-up on the rail until the domain is NORMAL
       and its first sample is in, the loop takes no down decision.
     - ``avs_cluster_powerup`` (period 1 us, DOWN_COUNT 1, reset released,
       no hang)
   * - A2
     - L2, DMA or CLn_MEM, which have no monitor, are powered up on a rail
       trimmed to -5. No clearing step runs, so the domain runs on a trim
       measured without it. With every cluster off and some CLn_MEM on, no
       monitor is live and the negative trim stays unchecked.
     - high
     - The clear and the reset hold apply to every domain with a clock on
       the rail. A sample with no answer clears the negative part.
     - ``avs_unmonitored_powerup`` (L2 on NOC, CLn_MEM on COMPUTE),
       ``avs_no_live_clear``
   * - A3
     - A down trim is handed over while the rail's step settles, then an
       OPP_REQ raise follows. The transition clears the trim to 0, and the
       queued -4 is applied afterwards at the new frequency.
     - high
     - The rail controller reads the wanted trim when it starts a step. A
       transition clears the negative part of the wanted trim in the cycle
       it starts.
     - ``avs_down_then_raise``, with the voltage checked against the
       silicon model at every moment
   * - A4
     - Period 2 us and a 10 us regulator step. Samples taken before the
       step settles keep deciding up, the trim winds to the ceiling, then
       falls faster than the rail moves and swings to CRIT.
     - medium
     - One step outstanding: the next sample waits for the applied trim.
       The run above HI restarts after every applied step and up decision.
     - ``avs_slow_regulator`` (no CEILING or CRIT flag, trim settles)
   * - A5
     - A CRIT answer waits for a hung monitor's timeout (about 1,800
       cycles) before the decision, and a lower for a warn cap that starts
       at once discards the CRIT reading.
     - medium
     - Each answer is compared with CRIT as it is captured and acts at
       once. A pending up step runs before a transition.
     - ``avs_crit_latency`` (one hung monitor, latency against the 8-cycle
       target), ``avs_crit_therm_cap``

Review of release 1.1
---------------------

A reading of the AVS RTL, the rail controller, the domain controller's
reset hold, the top, the constraints, the waivers, the test lists and the
mutant table after release 1.1 found the faults below. A design fault has a
test that fails on the release 1.1 design and passes now.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - Firmware sets the AVS lock at boot. A regulator timeout in a trim
       step stops the loop, and the AVS_CTRL write that restarts it ends
       with PSLVERR, so the loop stays stopped until a cold reset, and
       firmware cannot disable AVS either.
     - medium
     - Under the lock an AVS_CTRL write is taken when it keeps PERIOD,
       DOWN_COUNT and STEP_UP and sets no clear EN bit, so firmware can
       clear EN or restart a stopped loop with the same value. AVS_ERR
       stays writable.
     - ``avs_lock_restart`` (fails on release 1.1); unit testbench ``regs``
   * - V2
     - A cluster powered up on a COMPUTE rail trimmed below 0 waits in
       RESET for the clearing step. With a regulator that never answers,
       each clearing step times out and the domain waits in RESET with no
       bound and no PD_ERR, and so do its children and the request.
     - medium
     - A trim step that times out while a held power-up waits takes the
       domain to FAULT through clock stop, isolation and switch-off,
       without a quiesce, with PD_ERR.TRIM. FAULT then follows the switch
       timeout rules.
     - ``avs_hold_vreg_fault`` (fails on release 1.1); unit testbenches
       ``power`` and ``avs``; proof job ``power/pd_order.sby:prove`` (FAULT
       parked safe, a trim fault leaves RESET)
   * - V3
     - Found while fixing V2. A power-down cancelled before POWEROFF
       unwinds through RESET with its reset never asserted. With a negative
       trim on its rail it waited in RESET with no bound, because nothing
       starts a clearing step for a domain that never left OFF.
     - medium
     - The unwind leaves RESET without waiting for the trim, because the
       domain ran at that trim when its power-down started.
     - unit testbench ``power`` (unwind under a negative trim); proof job
       ``power/pd_order.sby:prove`` (the unwind leaves RESET), which fails on
       the old controller
   * - V4
     - The DVFS rail controller held about 840 lines of logic in one
       module, with a 330-line sequential block.
     - low
     - Split into the rail sequence and modules for the regulator step,
       the PLL pair, the slice park and return, and the voltage check, each
       with its own assertions. Behaviour unchanged.
     - every DVFS and AVS test, the ``avs/avs_formal.sby`` proof jobs, the
       re-pointed mutant rows, and ``make synth`` with the same or better slack
   * - V5
     - Seeds 31 and 32 of ``random_overtake`` left the random list when
       its overtake check was added, although a failing case stays in.
     - low
     - Both are back in the random list. Seed 32 fails the overtake count
       in the simulator (its design checks pass) and is a known issue.
     - ``random_overtake`` seeds 31 and 32 in ``random.list``. Seed 31 under
       Verilator is a known issue and seed 32 in the simulator is still listed
       as one. The other two runs reached every overtake case in the release
       1.2 CI run, as did seed 32 in the simulator.
   * - V6
     - The top computed the reset-release hold in logic of its own, and
       the AVS unit decoded the domain states twice. The report block of
       the AVS proof twin repeated the power twin's.
     - low
     - shp_avs drives the hold and trim-fault vectors with their
       assertions and decodes each domain state once. One report task in
       the unit package serves both twins.
     - unit testbenches ``avs``, ``avsformal`` and ``pdformal``

Droop-triggered clock stretching
--------------------------------

Droop-triggered clock stretching changes the architecture, so its plan had
the same review against the requirements and the released design before
any RTL was written. Each row was fixed in the plan and the specification,
and each has the test named in the last column.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - A fixed threshold a margin below the OPP 7 voltage. A warn cap
       lowers COMPUTE below it, every detector stays high, all 16 COMPUTE
       clocks run at half rate on top of the cap, STUCK fires and the
       cluster meters stay masked. Set for the lowest OPP instead, a real
       droop at OPP 7 never reaches it. A negative AVS trim does the same.
     - high
     - The threshold is a margin below the COMPUTE rail's lowest code of
       the moment, lowered with the request of a step down and raised after
       the ack of a step up, AVS steps included.
     - ``droop_opp_threshold``
   * - D2
     - D = 1, a raise from a 400 MHz to a 450 MHz PLL. The mux gap is up to
       9.4 ns, within 4 slow periods (10 ns). Removing the last old or the
       first new edge makes it 11.9 or 11.7 ns.
     - medium
     - No edge is removed from the time a switch request is seen in the
       divider's clock until the first edge on the new source has passed,
       and the pattern restarts with a pass.
     - ``droop_raise_switch``
   * - D3
     - droop_i high for 1.5 ns between two edges of a 450 MHz slice clock.
       The slice misses it, shp_droop counts it and starts a meter mask
       that ends at a stretching flag that never rises.
     - medium
     - A pulse catcher in the slice as well. The caught-edge part of the
       meter mask lasts longer than the attack bound and the flag's
       synchronizer delay, and then the flag alone holds it.
     - ``droop_short_pulse``, ``droop_meter_windows``
   * - D4
     - D = 4, a droop just after undivided edge 1 with a registered
       decision stage: the first removal is at edge 8, past D + 2. In a
       release, a droop just after a removed edge must let the next edge
       pass, so the first removal comes 2D later.
     - medium
     - The deepest level uses the throttle's own path with no extra stage,
       and the lighter levels are registered. The target is restated: from
       D + 2 undivided periods after the droop, no two divided edges in a
       row pass.
     - ``droop_attack_low``, ``droop_attack_high``; proof job
       ``clk/clk_pulse.sby:stretch`` on the slice harness
   * - D5
     - Firmware locks the droop group at boot and a detector sticks.
       Clearing EN, DROOP_ERR and DROOP_CNT get PSLVERR and the cluster
       runs at half rate until a cold reset.
     - medium
     - The lock covers the margins, DROOP_LIMIT, HOLD, STEP and the
       setting of EN. Clearing EN, DROOP_CNT and DROOP_ERR stay writable.
     - ``droop_stuck_lock``; unit testbench ``regs``
   * - D6
     - D = 16 and a STEP of 32 undivided cycles. A release level ends
       before it removes an edge, so the rate comes back in one jump.
     - low
     - HOLD and STEP count divided periods, and STEP is at least 8.
     - ``droop_release`` (dividers 1 and 16)

Activity-based power capping
----------------------------

Power capping per cluster changes the architecture, so its plan had the
same review against the requirements and the released design before any
RTL was written. Each row was fixed in the plan and the specification, and
each names its top-level test.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - CL0 capped at level 1 with the stretching flag read as any level
       other than none. The flag stays high while capped, so no window
       counts toward a release and the level only gets deeper. The droop
       mask hides a lost CL0_CORE clock for as long as the cap holds, and
       DROOP_STAT shows stretching with no droop.
     - high
     - The stretching flag means a droop level deeper than the cap level
       the slice has taken. DROOP_STAT, the droop meter mask and the
       release rule read that flag.
     - ``pcap_release`` (release to 0 after the workload falls, DROOP_STAT
       0 under a cap alone), ``pcap_lost_capped``
   * - P2
     - CL4 capped at level 5 and powered down while busy. QUIESCE drops the
       level to 0, the deny returns CL4 to NORMAL uncapped, the retry after
       the backoff drops it again, and CL4 runs over budget for as long as
       the job runs, with no error.
     - high
     - The level and the release run are kept through QUIESCE and
       CLK_STOP and dropped only on entering POWEROFF or FAULT.
     - ``pcap_mode_kept`` (deny, cancelled power-down, SLEEP entry
       aborted by a deny)
   * - P3
     - CL6 on REF/32 with a 2 us period. At level 1 the handshake outlasts
       the period, windows become two periods long, the estimate doubles
       and the level winds up to 7 with CEILING for good. The first answer
       after EN is set (a count since reset) and after a deny or IDLE (up
       to two periods) give the same false deeper step.
     - high
     - The cluster closes its window at the request edge. Only a window of
       exactly one period, clean of mode changes, transitions and level
       changes, is judged, and every other answer only opens the next
       window. A tick that finds the handshake open is skipped and sets
       PCAP_ERR.OVERRUN.
     - ``pcap_slow_cluster`` (OVERRUN with no ratchet; EN set after a long
       busy time, IDLE exit and a deny return)
   * - P4
     - CL7 capped at level 2 for hours with its range check skipped. A
       divider upset to 1 or a mux left on the wrong source runs CL7 at
       twice its rate with no CLK_FAIL.
     - high
     - The range check stays on while capped, against the cap pattern's
       rate. Only the window in which a level change is seen and the two
       after it are masked.
     - ``pcap_range_capped`` runs the PLL of a capped CL7 25 percent fast.
       No test yet upsets the divider or the mux of a capped clock.
   * - P5
     - CL1_CORE at 450/8, HYST 6, a budget between the level 1 and level 2
       rates. A jitter of one edge per window makes the level visit 1, 2
       and 3 for ever.
     - medium
     - The release is predicted: the estimate scaled to the next lighter
       level must be below the budget less the HYST band. The window in
       which a new level lands is not judged.
     - ``pcap_budget_levels``, ``pcap_step_converge``
   * - P6
     - All eight clusters answer in one cycle, and cluster 7 is over budget
       with its slices on the 100 MHz reference. One shared estimate
       pipeline takes cluster 7 seven cycles late and its level leaves
       shp_pcap 15 cycles after the ack edge. With up to one undivided
       period (4.5 cycles) to the first sampling edge of the slices, they
       run the level 3.5 cycles later than the target of 16 cycles plus 4
       undivided periods allows.
     - medium
     - Two estimate pipelines, clusters 0 to 3 and 4 to 7. An answer waits
       at most three cycles, and the level leaves within 11 cycles.
     - unit testbench ``dv/unit/pcap`` (eight at once,
       ``pcap_latency_met``)
   * - P7
     - A deeper decision changes the level, and an EN clear reaches
       shp_pcap in the next cycle with a sample tick in it. The step-down
       takes the level back at once, so it changes k to k + 1 to k one
       cycle apart, and the slices, which take a level only after two
       equal samples, may never run k + 1.
     - medium
     - The step-down skips a tick when the level changed in a cycle after
       the previous tick. An assertion in shp_pcap checks that no level
       changes twice within one microsecond tick interval, except for the drop
       to 0.
     - unit testbench (EN clear after a step), ``pcap_formal.sby`` step
       job
   * - P8
     - CL1 at 450/8 with HYST 6 and its budget just below the level 0
       estimate. The release from level 1 scaled the estimate by 64/63, as
       if level 0 kept 8 edges of every 9, but level 0 keeps every edge and
       runs 8/7 of the level 1 rate. Level 1 releases and level 0 is over
       budget at once, so the level moves between 0 and 1 every few
       periods.
     - medium
     - The release from level 1 scales the estimate by 8/7. The levels
       above 1 keep (9 - k)^2 / ((10 - k)(8 - k)).
     - ``pcap_budget_levels`` (CL1 on one level once the loop has
       converged); unit testbench ``dv/unit/pcap`` (level 1 boundary)

P8 was found in verification after the RTL was written. Its fix went into
the specification, the RTL and both models.

Top-level verification of release 1.3
-------------------------------------

Release 1.3 was verified at the top level against its specification, and
the faults below were found. Mending them turned up V3, V6 and V7. Each
covering test fails on the RTL of release 1.3.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - CL5 powered down and up, and its device denies the PST_ON request
       after the reset release. The P-Channel controller blocks the denied
       state until the domain controller asks for another, which it never
       does in NORMAL. The channel stays at PST_OFF and a later power-down
       of CL5 waits for ever. The SLEEP and OFF exits and the warm reset of
       a NORMAL cluster hang the same way.
     - high
     - A denied PST_ON is asked again at the next microsecond tick for as
       long as the device denies, with the LPI timer running across the
       retries. ``p_denied_o`` is never 1 for PST_ON.
     - ``lpi_p_on_deny_power_up``, ``lpi_p_on_deny_warm``,
       ``lpi_p_on_deny_sleep_exit``, ``lpi_p_on_deny_timeout``; unit
       testbench ``lpi``; ``lpi_order.sby`` prove
   * - V2
     - L2 with RET_EN, and a power-up target that reaches its controller
       in the first cycle of SAVE. SAVE tests the target ahead of its
       count, so ``ret_save_o`` lasts one cycle.
     - medium
     - SAVE runs to its end and reads the target in its last cycle.
       Assertions and a proof check that both retention pulses last
       exactly 2 cycles.
     - ``pd_save_cancel_sweep``, ``mode_sleep_p_deny`` (the pin check of
       every test); unit testbench ``power``; ``pd_order.sby`` prove
   * - V3
     - A power-down with SRAM_OFF set, unwound from SAVE by a new target.
       The SRAM pins went to SRAM_OFF at the entry to SAVE, so the domain
       returned to NORMAL with its SRAMs lost and no reset.
     - high
     - The SRAM pins go to SRAM_OFF at the entry to POWEROFF, which no
       cancel can unwind. An assertion checks that SRAM_OFF is seen only
       while the soft reset is held.
     - unit testbench ``power`` (SRAM pins through SAVE, POWEROFF and OFF);
       ``pd_order.sby`` prove
   * - V4
     - A watchdog warm reset, then a brownout 2 to 6 ns wide between two
       ``ref_clk`` edges. The brownout resets the chip, but the cause log
       sees it only through a two-flop synchronizer, which misses it, and
       RST_CAUSE keeps the watchdog.
     - medium
     - Brownout is caught asynchronously in the POR-only domain and logged
       from the catch.
     - ``rtr_brownout_narrow``, ``rtr_brownout_narrow_sw_debug``; unit
       testbench ``rst``
   * - V5
     - The device wake level of shp_lpi is decoded from state bits and
       reaches a ``ref_clk`` synchronizer without a flop. A Q-Channel
       passing from Q_EXIT to Q_RUN can show Q_STOPPED while its bits
       settle, and with QACTIVE high a ``ref_clk`` edge records a device
       wake that no device asked for.
     - medium
     - The wake level leaves a ``sys_clk`` register of shp_lpi.
     - ``make lint`` (synchronizer input check); unit testbench ``lpi``
       (the registered level)
   * - V6
     - The cold and warm reset levels of shp_rst are decoded from state
       registers and reach synchronizers in ``sys_clk`` and ``ref_clk``.
     - medium
     - Both come from flops, with the same cycle timing.
     - ``make lint``; unit testbench ``rst``
   * - V7
     - The top ORs each domain's clock-stop request with the IDLE stop
       and 38 slice synchronizers sample the OR.
     - medium
     - shp_clkgen registers the request and the arm on ``sys_clk``
       before the slices.
     - ``make lint``; unit testbench ``clkgen``
   * - V8
     - RO_DIV moves from 32 to 6 with bit 2 arriving 2.0 ns after the
       others, inside the one-PLL-period bound of the constraints. The
       pre-divider takes 2 after two agreeing RO samples and runs at RO/2.
       A move from 5 to 8 can pass through 1.
     - medium
     - The divider bus is bounded at 500 ps, below one RO period, and the
       pre-divider refuses any divider below 4. The unreachable
       divide-by-1 bypass is removed.
     - unit testbenches ``prediv`` (skewed bits across the output phase)
       and ``clkgen``; ``make synth`` and ``make pnr`` (the bound met)
