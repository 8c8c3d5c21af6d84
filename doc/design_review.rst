Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and
reported faults they could show. A second reading of the plan against the
requirements added cases R1 to R6. Each row gives the failing case, its
severity, the change made, and the test or run that covers it. A row whose
last column says "not covered" has no passing test yet.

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
     - top-level test ``review_1_deny_in_pair``; power unit test (deny, backoff, forced deny in hot shutdown)
   * - 2
     - A watchdog warm reset while a device hangs. The warm-reset quiesce of
       HOST's traffic never completes, so the reset never asserts.
     - high
     - The warm-reset quiesce retries denies and forces after LPI_TIMEOUT,
       logged in LPI_FORCED.
     - top-level test ``review_2_wdog_hung_device``; Q-Channel unit test (forced stop of a device that never accepts)
   * - 3
     - An OTP power-down list of {BOOTROM}, {MEMCTL} or {MGMT}. A boot target
       of "all except the list" is invalid and would be dropped whole, or
       would boot MGMT without its ROM.
     - high
     - Boot powers every domain on, then submits the list as an ordinary
       power-down request once MGMT is released. An invalid list only sets
       PD_ERR with the boot source.
     - top-level tests ``review_3_otp_bootrom``, ``boot_otp_invalid``, ``boot_otp_list``; the OFF-exit case is not covered, because the OFF mode is not built
   * - 4
     - RST_REQ = WARM moves HOST_PIPE and the cluster clocks to the boot
       clock, so the PCIe link drops and CLK_CFG no longer describes the
       clocks.
     - high
     - A warm reset touches neither the clock generator nor DVFS. Only a cold
       reset returns the clocks to their boot settings.
     - top-level test ``rst_sw_warm`` and the reset unit test (core reset and clocks untouched); HOST clock gaps under a warm reset are not measured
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
     - top-level test ``review_7_powerup_overhead`` (PLL and reference), passes
   * - 8
     - Power-down overhead is about 35 cycles for a reference-clocked domain,
       over the 32-cycle budget.
     - high
     - The gate closes from the device's accept in the slice's own clock,
       overlapping the report to sys_clk.
     - top-level test ``review_8_powerdown_overhead`` fails on the reference (35 cycles against 32); listed as a known issue
   * - 9
     - Critical sample to throttle through a divider reload takes about 24
       cycles at divide-by-16, over the 16-cycle budget.
     - high
     - Filter update and trip compare in two stages. The throttle swallows
       pulses at the slice gate instead of reloading the divider.
     - top-level tests ``therm_crit_throttle_opp0`` and ``therm_crit_throttle_opp7`` pass; ``review_9_throttle_div16`` fails (17 cycles against 16 at divide-by-16) and is listed
   * - 10
     - A PLL stops for one window and resumes. An asynchronous clear of the
       old mux side lands inside a high phase and leaves a narrow pulse. A
       slow but live RO/32 can exceed a short timeout.
     - medium
     - The clear passes a latch open only while the old clock is low, with a
       second timeout for a clock stuck high. The timeout exceeds three
       periods of the slowest legal source.
     - top-level tests ``review_10_pll_pause_no_narrow_pulse`` and ``clock_mux_stopped_source``; bounded formal pulse-width check of the mux and divider at two sources (depth 60, ``make formal``)
   * - 11
     - Strict level priority lets firmware starve a waiting cluster. Lowering
       RUSH_LIMIT while four domains ramp breaks the budget check at once.
     - medium
     - Tokens are granted in arrival order, with level and index only as the
       tie-break. A lowered limit applies to new grants only.
     - top-level test ``review_11_rush_lower``; formal token proofs with RUSH_LIMIT free (``make formal``)
   * - R1
     - Retention restore while the domain reset is still held clears the
       restored state. Letting restore override reset would load never-saved
       latches at first boot.
     - high
     - The domain leaves isolation with its clocks running under reset, the
       reset is released, and only then is the restore pulsed with the clocks
       gated. No restore is issued without a valid save.
     - top-level test ``review2_1_retention`` and the power unit test; the restore on the reference adds about 36 cycles and misses the 48-cycle budget, listed
   * - R2
     - A NOC or SOC operating-point change parks the DDR PHY and PCIe PIPE
       clocks on the reference and returns them at a new PLL frequency under
       live traffic.
     - high
     - PLL3 stays at 450 MHz in every SOC operating point, so a SOC change moves only the voltage. A relock of PLL2 or PLL3 is refused with DVFS_ERR.REFUSED while MEMCTL_PHY, HOST_PIPE or UART runs on it. DDR self-refresh coordination remains later work.
     - top-level test ``clock_soc_opp_fixed_rate`` and ``dvfs_noc_relock_memctl``; the DVFS unit test (refusal, then acceptance with MEMCTL_PHY gated)
   * - R3
     - A cluster SRAM whose switch never acks leaves its cluster waiting in
       WTGOOD, and the release chain waits for it, so MGMT is never released.
     - high
     - While a parent is in FAULT its descendants are held in OFF with
       PD_ERR.dep and the release chain skips them. They start again when the
       parent is retried.
     - top-level test ``review2_3_cl3mem_no_ack``; the reset unit test (CL3 held off, MGMT released last)
   * - R4
     - A watchdog warm reset in IDLE with MGMT clock-stopped. The mode stays
       IDLE and the MGMT clock stays gated, so the CPU cannot leave reset.
     - high
     - A warm reset returns the system mode to ACTIVE, and the release chain
       waits for the clocks of each powered domain to run.
     - top-level test ``review2_4_wdog_in_idle`` fails because the IDLE mode is not built; the warm-reset return to ACTIVE is built; listed
   * - R5
     - The reference stops while a slice runs on it. The meters and the mux
       timeout both count on the reference, so nothing moves the slice.
     - high
     - Reference loss is detected by a counter on the pre-divided RO, which
       fails the reference over, and the dead-source timeout of a reference
       leg is counted on the RO.
     - top-level test ``clock_ref_loss_dma``; clock-monitor unit test (REF loss detected on the RO)
   * - R6
     - Power-up and power-down overheads exceed 48 and 32 cycles on slow or
       divided domain clocks, since the device's Q-Channel exit and the gate
       alignment run on the divided clock.
     - high
     - NORMAL is reported when the Q-Channel exit is requested, the reset
       release of a single domain uses a short extender, and a clock stop
       ends the divided period early on a source edge.
     - top-level test ``review2_6_overhead_div64``: power-down passes (21 cycles), power-up fails at 85 cycles against 48 because a reset released in a clock divided by 64 needs two divided edges; listed
