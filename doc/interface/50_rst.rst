Resets (shp_rst)
================

shp_rst takes the reset sources, keeps the reset cause, makes the three
internal resets of the PRCM and drives the 32 functional resets of the
chip. The source logic, the cause log and the core reset sequence run on
ref_clk. The per-domain release control, the staged release chain and the
warm-reset sequence run on sys_clk under ``core_rst_n``. Each of the 32
outputs ``rst_no[r]`` leaves through its own ``shp_rst_sync`` (two flops)
in generated clock ``RST_CLOCK[r]``, so it asserts asynchronously and
releases on the second edge of its own clock. A reset therefore releases
only while its clock runs.

We follow the reset sequence of "Power Reset & Clock Management" (section
Reset Sequencing): a first extender that holds the core until the boot
divider has reloaded, a shift chain that releases the modules one stage at
a time, and the CPU last.

Sources and classes
-------------------

.. list-table::
   :header-rows: 1

   * - Source
     - Input
     - Class
     - Taken as
   * - POR
     - ``por_ni`` low
     - power-on
     - asynchronous, resets everything
   * - brownout
     - ``brownout_i`` high
     - power-on but keeps the cause
     - asynchronous, resets all but ``aon_por_n`` logic
   * - watchdog
     - ``wdog_req_i`` rising
     - warm, cold when RST_CFG sets ``wdog_cold_i``
     - two-flop synchronizer on ref_clk, rising edge
   * - debug
     - ``dbg_req_i`` rising
     - warm, cold when RST_CFG sets ``dbg_cold_i``
     - two-flop synchronizer on ref_clk, rising edge
   * - software
     - ``sw_rst_req_valid_i`` rising with ``sw_rst_req_i`` COLD or WARM
     - as written to RST_REQ
     - ref_clk, one request per rising edge of the valid
   * - thermal
     - ``therm_rst_i`` pulse (sys_clk)
     - cause only
     - pulse synchronizer into ref_clk

``wdog_req_i`` and ``dbg_req_i`` must stay high for at least two ref_clk
cycles to be seen. A level that stays high counts once. The thermal source
asserts no reset: the hot shutdown itself is run by shp_pd_sched and the
later cold boot by shp_aon_ctl. A software request with
``sw_rst_req_i`` = NONE is ignored.

Reset cause
-----------

``rst_cause_o`` (RST_CAUSE) sits on ref_clk under ``aon_por_n`` only, so it
survives every reset but POR. POR sets it to POR. Every accepted request
writes its source. When several arrive in the same ref_clk cycle the
highest wins, in this order: POR, brownout, thermal, watchdog, debug,
software. A request that is merged into a reset already running (see
"Requests that meet") does not change the cause. Brownout is recorded
from ``brownout_i`` through a two-flop synchronizer under ``aon_por_n``.

Internal resets
---------------

.. list-table::
   :header-rows: 1

   * - Reset
     - Asserted (asynchronously) by
     - Released
   * - ``aon_por_no``
     - ``por_ni`` low
     - second ref_clk edge after ``por_ni`` rises
   * - ``aon_rst_no``
     - ``por_ni`` low or ``brownout_i`` high
     - second ref_clk edge after both are inactive
   * - ``core_rst_no``
     - ``aon_rst_no``, or the core hold of a cold reset
     - second sys_clk edge after the core hold drops

The core hold is a ref_clk flop. After ``aon_rst_no`` releases it waits
until ``boot_release_i`` and ``ro_div_reloaded_i`` are both 1, then counts
the first extender of 8 ref_clk cycles and drops. sys_clk at that point is
the RO boot clock, which runs because the divider has reloaded.

Domain reset control
--------------------

Each reset ``r`` belongs to domain ``RST_DOMAIN[r]`` and release stage
``RST_STAGE[r]``. A sys_clk flop per reset, the release enable, drives the
asynchronous reset input of the output synchronizer. It is cleared by
``core_rst_n`` and never set while ``core_rst_n`` is low.

- The enable clears at the sys_clk edge after ``soft_rst_hold_i[d]`` is
  seen high, and at the assert step of a warm reset. Clearing asserts
  ``rst_no[r]`` at once, without a clock.
- It is set by the release chain, or by the domain's own extender, as
  below. A domain is ready when ``soft_rst_hold_i[d]`` is 0 and
  ``clk_running_i[d]`` is 1. No path sets the enable of a domain that is not
  ready.

Every ``rst_no[r]`` comes back into sys_clk through a two-flop
synchronizer.

.. list-table::
   :header-rows: 1

   * - Output
     - Value
   * - ``rst_released_o[d]``
     - every reset of ``d`` has its enable set and reads released in
       sys_clk
   * - ``rst_asserted_o[d]``
     - not ``rst_released_o[d]``: some reset of ``d`` is asserted or still
       on its way out
   * - ``mgmt_released_o``
     - ``rst_no[20]`` (MGMT CPU) through a two-flop synchronizer on ref_clk

Release of a single domain
--------------------------

A domain that is not part of a running chain releases through its own
extender. It must be ready at two consecutive sys_clk edges. The enable of
every reset of the domain is set at the second, and the domain's resets
leave together. From the edge at which shp_pd_ctl drops
``soft_rst_hold_o`` (clocks already running) the path is:

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - extender, two ready samples
     - 2 sys_clk
   * - output synchronizer in the reset's clock
     - 1 to 2 periods of that clock
   * - synchronizer back into sys_clk
     - 1 to 2 sys_clk
   * - ``rst_released_o`` decode
     - 0

That is at most 4 sys_clk cycles plus two periods of the reset's clock:
6 cycles with the domain clock on a PLL at the sys_clk rate, and 13 cycles
with the domain clock on the 100 MHz reference and sys_clk at 450 MHz.

Two cycles are enough because the long hold already happened: the domain's
reset was asserted through POWEROFF, the switch ramp and the whole
PWRGOOD_CNT count, and its clocks run under reset from ISO_OFF on. The
extender only makes sure that the clocks run at two common edges before the
release. The staged extender of the chain, RST_STAGE_CYCLES, spreads many
domains apart and is not needed for one.

Staged release chain
--------------------

The chain runs the stages 0 to 4 in order. It starts in two cases:

- group power-up: ``powering_up_i`` of NOC rises. Every domain depends on
  NOC, so this happens only when the whole chip comes up (boot, cold reset,
  OFF exit, the cold boot after a hot shutdown), and every domain is
  expected to come up with it;
- warm reset, at its release step.

At the start the chain takes RST_STAGE_CYCLES (``stage_cycles_i``) and its
member set: every domain for a group power-up, and for a warm reset the
domains it asserted plus those powering up at that moment. Members are not
released by their own extender until the chain has passed their last
stage.

.. list-table:: Per stage s
   :header-rows: 1

   * - Step
     - Exit condition
   * - wait
     - every member domain with a reset in stage s is ready or skipped
   * - release
     - one cycle, sets the enables of the stage-s resets of the ready members
   * - settle
     - every reset set at this stage reads released in sys_clk
   * - extend
     - RST_STAGE_CYCLES sys_clk cycles (0 allowed)

A member is skipped when it is not powering up and it is in FAULT or one of
its parents is in FAULT (the domain is held off). For a warm-reset chain a
member is also skipped when it is not powering up and has left NORMAL
(a power-down started). A member in OFF that is not skipped is waited for,
because in a group power-up it is waiting for its rush token. Resets of a
member that the chain skipped are released later by the domain's own
extender.

Stage membership comes from the reset table: stage 0 NOC, stage 1 the
memories, MEMCTL, L2, BOOTROM and PERIPH, stage 2 the cluster fabrics,
stage 3 HOST, DMA and the cluster cores, stage 4 the MGMT CPU.

A ready member is released only at its stage, and a domain only becomes
ready in RESET after its parents are NORMAL, so a parent's reset is always
released first. The chain does not release a stage until the clocks of its
ready members run, which covers a warm reset that arrives while the system
is in IDLE: shp_aon_ctl returns the mode to ACTIVE on ``warm_rst_o`` and
the chain waits for the clocks to come back.

With the stage count at its reset value of 8 and every clock on a PLL at
the sys_clk rate, a stage with all members ready takes 1 (wait) + 1
(release) + 4 to 6 (settle) + 8 cycles.

Cold reset
----------

A cold reset other than POR and brownout (software cold, or a watchdog or
debug request configured cold) runs on ref_clk:

1. ``cold_rst_o`` rises at the edge after the request. shp_clkgen returns
   every slice to its boot setting through the glitch-free path and raises
   ``clk_boot_done_i``.
2. The core hold waits for ``clk_boot_done_i`` (two-flop synchronizer) or
   for 256 ref_clk cycles from the rise of ``cold_rst_o``, whichever comes
   first.
3. The core hold rises and asserts ``core_rst_no`` at once. Every domain
   reset asserts with it, and shp_pd_ctl returns every domain to OFF.
4. After 8 ref_clk cycles ``cold_rst_o`` drops.
5. The core hold then waits, as at boot, for ``boot_release_i`` and
   ``ro_div_reloaded_i``, counts the 8-cycle first extender and drops.
   shp_aon_ctl redoes the boot from the core release, and the group
   power-up that follows runs the chain.

Warm reset
----------

A warm reset touches no clock, PLL, rail, power state, retention or
configuration, and it does not assert ``core_rst_n``. HOST's reset is cold
only, so the PCIe link stays up. The ref_clk side holds a request flag that
crosses into sys_clk through a two-flop synchronizer. The sequence on
sys_clk:

1. Start, once no chain is running. ``warm_rst_o`` rises. The warm set is
   every domain in NORMAL with at least one warm-class reset (every domain
   but HOST).
2. Quiesce. ``warm_quiesce_req_o`` is the warm set. shp_lpi stops each
   Q-Channel with denies retried at once and forces a stop after
   LPI_TIMEOUT, logged in LPI_FORCED. The step ends when
   ``warm_quiesce_done_i`` has been 1 at an edge at least two cycles after
   the request rose.
3. Assert. The enables of the warm-class resets of the warm set clear in
   one cycle. ``warm_quiesce_req_o`` drops, and the Q-Channels stay stopped
   because they follow the domain reset.
4. Hold, until every asserted reset reads asserted in sys_clk, then
   RST_STAGE_CYCLES cycles.
5. Release through the chain.
6. ``warm_rst_o`` drops once the chain has finished and the ref_clk request
   flag has cleared.

The ref_clk flag clears when it sees ``warm_rst_o``, so a request that
arrives while a warm reset is in progress is merged into it.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Running
     - New request
     - Outcome
   * - any
     - POR or brownout
     - everything resets, cause POR or brownout
   * - nothing
     - two or more in one cycle
     - cold if any is cold, else warm; cause by priority
   * - warm reset
     - warm
     - merged, cause unchanged
   * - warm reset
     - cold
     - the cold reset starts, its ``core_rst_n`` ends the warm one, cause
       written
   * - cold reset, or core held at boot
     - warm or cold
     - dropped, cause unchanged
   * - release chain
     - warm
     - the warm reset starts when the chain ends
   * - any
     - thermal
     - cause written, no reset

Reset of one domain alone
-------------------------

- ``aon_por_no``: only the cause log and the POR-only values in shp_aon_ctl.
  It never asserts alone, because POR asserts all three.
- ``aon_rst_no`` (brownout): the source logic, the cold sequence and,
  through the core hold, ``core_rst_no`` and every domain reset. The cause
  survives.
- ``core_rst_no`` (cold reset): the per-domain release enables clear, so
  every output reset asserts. The warm sequence and the chain return to
  idle and sys_clk inputs are ignored until release. Nothing on ref_clk is
  affected.
- A generated clock that stops: its resets can still assert, and their
  release waits for the clock.
- ``rst_no[r]`` itself resets nothing in the PRCM.

Assertions
----------

- No release enable is 1 in the cycle after its domain held soft reset, and
  an enable rises only when its domain was ready.
- The warm assert step never changes the enable of a cold-only reset.
- The chain stage only increases while the chain runs, and MGMT, when it is
  a chain member, is released only at the last stage.
- ``warm_quiesce_req_o`` is 0 outside a warm reset.
- The core hold drops only with ``boot_release_i`` and
  ``ro_div_reloaded_i`` at 1, and stays set through the cold hold.
- ``cold_rst_o`` rises only on a cold request taken while the core runs,
  and no warm request is pending while it is high.
