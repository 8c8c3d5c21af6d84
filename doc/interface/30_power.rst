Power domains (shp_pd_ctl, shp_pd_sched)
========================================

Each of the 24 power domains has its own controller, shp_pd_ctl, which runs
the power-down and power-up sequences at the domain's pins. One scheduler,
shp_pd_sched, owns the target vector (one bit per domain, 1 is on), checks
every request against the dependency graph and the table of valid power
states, orders the domains and hands out the rush tokens. Both run on
``sys_clk`` and are reset by ``core_rst_n``. The state sequence follows the
power state controller of "Power Reset & Clock Management" (section Power
State Controller FSM), with the quiesce, clock and retention steps that this
chip adds.

All cycle counts below are ``sys_clk`` cycles. "At entry" means at the edge
that loads the new state, so a registered output changes in the same cycle
as ``state_o``.

Domain controller
-----------------

After ``core_rst_n`` every controller is in OFF with both switches open,
isolation on, the soft reset held, clocks stopped, ``q_stop_req_o`` 1 and
the SRAM pins at ``SRAM_OFF``. Every output is a flop.

States and outputs
~~~~~~~~~~~~~~~~~~

The table gives the outputs of each state on the normal paths. Columns:
trickle and main switch enables, ``iso_en_o``, ``soft_rst_hold_o``,
``clk_stop_req_o``, ``clk_stop_arm_o``, ``q_stop_req_o``. ``state_o`` uses
``pd_state_e``. Code 7 (PD_QEXIT) is never reported, because the Q-Channel
exit is requested at the entry to NORMAL.

.. list-table::
   :header-rows: 1

   * - State
     - trk
     - main
     - iso
     - rst
     - stop
     - arm
     - q
     - Leaves when
   * - OFF (0)
     - 0
     - 0
     - 1
     - 1
     - 1
     - 0
     - 1
     - target on, token, hold-off 0, both chain acks low: TRICKLE
   * - TRICKLE (1)
     - 1
     - 0
     - 1
     - 1
     - 1
     - 0
     - 1
     - trickle ack: MAIN
   * - MAIN (2)
     - 1
     - 1
     - 1
     - 1
     - 1
     - 0
     - 1
     - main ack: WTGOOD
   * - WTGOOD (3)
     - 1
     - 1
     - 1
     - 1
     - 0
     - 0
     - 1
     - count done and ``parents_normal_i``: ISO_OFF
   * - ISO_OFF (4)
     - 1
     - 1
     - 0
     - 1
     - 0
     - 0
     - 1
     - ``clk_running_i``: RESET
   * - RESET (5)
     - 1
     - 1
     - 0
     - 0
     - 0
     - 0
     - 1
     - ``rst_released_i``: RESTORE if a save is valid, else NORMAL
   * - RESTORE (6)
     - 1
     - 1
     - 0
     - 0
     - see below
     - 0
     - 1
     - restore steps done: NORMAL
   * - NORMAL (8)
     - 1
     - 1
     - 0
     - 0
     - 0
     - 0
     - 0
     - target off, ``children_off_i``, ``q_running_i``, no backoff: QUIESCE
   * - QUIESCE (9)
     - 1
     - 1
     - 0
     - 0
     - 0
     - 1
     - 1
     - ``q_stopped_i``: CLK_STOP
   * - CLK_STOP (10)
     - 1
     - 1
     - 0
     - 0
     - 1
     - 1
     - 1
     - ``clk_stopped_i``: ISO_EN
   * - ISO_EN (11)
     - 1
     - 1
     - 1
     - 0
     - 1
     - 0
     - 1
     - one cycle: SAVE
   * - SAVE (12)
     - 1
     - 1
     - 1
     - 0
     - 1
     - 0
     - 1
     - two cycles with a retention save, else one: POWEROFF
   * - POWEROFF (13)
     - 1
     - 0
     - 1
     - 1
     - 1
     - 0
     - 1
     - one cycle: OFF
   * - FAULT (14)
     - 0
     - 0
     - 1
     - 1
     - 1
     - 0
     - 1
     - target off or hold-off: OFF. Token with target on, acks low: TRICKLE

Notes on the table:

- The switch-off order is main then trickle. POWEROFF drops the main enable
  and asserts the soft reset. The trickle enable drops at the entry to OFF,
  one cycle later. PD_STAT reads OFF without waiting for the chain acks to
  fall. A later power-up waits in OFF until both synchronized acks are low,
  because a stale ack would let the main stage close before the trickle
  stage has ramped again.
- WTGOOD drops ``clk_stop_req_o`` at its entry, which is after the main
  chain ack, so the clock restart runs during the power-good count. The
  domain is still isolated and its resets are held, so a running clock
  changes no state there. ISO_OFF then usually finds ``clk_running_i``
  already 1.
- ``clk_stop_arm_o`` is 1 in QUIESCE and stays 1 in CLK_STOP, so that it
  overlaps ``clk_stop_req_o``. The two are synchronized separately in each
  slice, and a gap between them would let a clock pulse through after the
  device has accepted.
- ``q_stop_req_o`` is 0 only in NORMAL. PD_STAT reads NORMAL from the cycle
  the Q-Channel exit is requested. The controller does not wait for the
  device's QACCEPTn, but it starts a power-down from NORMAL only while
  ``q_running_i`` is 1, so a new quiesce never overlaps an unfinished exit.
  This also holds a power-down while the domain is stopped for IDLE mode or
  a warm reset.
- ``token_hold_o`` is 1 from the entry to TRICKLE until the power-good count
  expires. It is also 1 while a domain in OFF or FAULT holds its token and
  waits for the chains to open. It is 0 everywhere else.
- ``powering_up_o`` is 1 from the entry to TRICKLE until the exit from RESET,
  and drops on any exit to OFF or FAULT. An unwind through ISO_OFF and RESET
  (below) does not raise it.

Power-up order
~~~~~~~~~~~~~~

From OFF (or FAULT on a retry) with ``target_on_i``, ``token_i`` and
``hold_off_i`` 0, and once both synchronized chain acks are 0. While either
ack is still 1 the controller stays in OFF (or FAULT) with ``token_hold_o``
1, under the switch timeout below.

1. TRICKLE: trickle enable 1, ``token_hold_o`` 1. Wait for the trickle
   chain ack.
2. MAIN: main enable 1. Wait for the main chain ack.
3. WTGOOD: ``clk_stop_req_o`` 0. The count is loaded with PWRGOOD_CNT at the
   entry and the state lasts PWRGOOD_CNT cycles (1 if PWRGOOD_CNT is 0) when
   the parents are already NORMAL. ``token_hold_o`` drops when the count
   expires. The state then waits for ``parents_normal_i``.
4. ISO_OFF: isolation off. Wait for ``clk_running_i``.
5. RESET: soft reset hold 0. Wait for ``rst_released_i``.
6. RESTORE, only with a valid save: ``clk_stop_req_o`` 1 and wait for
   ``clk_stopped_i``, then ``ret_restore_o`` 1 for 2 cycles, then
   ``clk_stop_req_o`` 0 and wait for ``clk_running_i``. The save is then
   no longer valid.
7. NORMAL: ``q_stop_req_o`` 0, ``done_evt_o``.

The SRAM pins return to ``SRAM_NORMAL`` at the entry to ISO_OFF.

Power-down order
~~~~~~~~~~~~~~~~

From NORMAL with ``target_on_i`` 0, ``children_off_i`` 1, ``q_running_i`` 1
and no deny backoff running (or ``force_i`` 1). RET_EN and SRAM_OFF of the
domain are sampled at this point and used for the whole sequence.

1. QUIESCE: ``q_stop_req_o`` 1, ``clk_stop_arm_o`` 1. Wait for
   ``q_stopped_i``.
2. CLK_STOP: ``clk_stop_req_o`` 1. Wait for ``clk_stopped_i``.
3. ISO_EN: isolation on, one cycle.
4. SAVE: with RET_EN (and the ``HasRetention`` parameter 1), ``ret_save_o``
   is 1 for the 2 cycles of the state and the save becomes valid. Without
   RET_EN the state lasts one cycle and any earlier save is dropped. The SRAM
   pins go to ``SRAM_OFF`` when SRAM_OFF is set for the domain, else to
   ``SRAM_RET``, at the entry to SAVE.
5. POWEROFF: main enable 0, soft reset hold 1, one cycle.
6. OFF: trickle enable 0, ``done_evt_o``.

Switch timeouts and FAULT
~~~~~~~~~~~~~~~~~~~~~~~~~

TRICKLE and MAIN load a timer with SW_TIMEOUT at their entry, and so does
the wait for open chains in OFF or FAULT. The timer counts down on
``us_tick_i``. The timer expires on the tick that finds it at 1 or 0,
so the wait lasts between SW_TIMEOUT - 1 and SW_TIMEOUT microseconds (one
tick with SW_TIMEOUT 0 or 1). On expiry the controller enters FAULT:

- both switches open, isolation on, soft reset held, clocks stopped,
  ``q_stop_req_o`` 1, SRAM pins ``SRAM_OFF``, ``token_hold_o`` 0;
- ``timeout_evt_o`` pulses for one cycle (shp_regs sets PD_ERR.timeout and
  raises the interrupt);
- any retention save is dropped.

A domain in FAULT leaves it:

- for OFF when its target is off or it is held off (a power-down request
  acknowledges the fault, with ``done_evt_o``);
- for TRICKLE when it gets a token with its target on. The scheduler grants
  a FAULT domain a token only after a new request that asks for it to be on
  (a retry). The token is ignored in the first cycle of FAULT, in which the
  scheduler still shows the token of the failed ramp.

The switch acks are asynchronous pins. Each passes a ``shp_sync_2ff``, so
the state changes at the second or third edge after the ack rises. A
cancelled power-up takes the cancel path below even if its timer expires in
the same cycle.

Deny
~~~~

A ``q_denied_i`` pulse in QUIESCE:

- without ``force_i``: ``deny_evt_o`` pulses, the controller returns to
  NORMAL (``q_stop_req_o`` 0) without ``done_evt_o`` and starts the deny
  backoff. The target is untouched. When DENY_BACKOFF cycles have passed in
  NORMAL the power-down starts again if the target is still off. A target
  that turns on cancels the backoff. ``force_i`` ends the backoff at once.
- with ``force_i``: ``deny_evt_o`` pulses and the controller stays in
  QUIESCE with ``q_stop_req_o`` 1, because shp_lpi retries a forced deny
  itself.

Cancel rules
~~~~~~~~~~~~

A request that is overtaken ends in the nearest safe state.

.. list-table::
   :header-rows: 1

   * - Where the target changes
     - Path
   * - QUIESCE, target on
     - NORMAL (the Q-Channel is released; shp_lpi finishes the handshake)
   * - CLK_STOP, ISO_EN or SAVE, target on
     - ISO_OFF, RESET, NORMAL. The soft reset was never asserted, so RESET
       passes as soon as ``rst_released_i`` reads 1. A save made in SAVE is
       dropped and the SRAM pins return to ``SRAM_NORMAL``.
   * - POWEROFF or OFF, target on
     - a full power-up from OFF, with a new token
   * - TRICKLE or MAIN, target off or hold-off
     - POWEROFF, OFF
   * - WTGOOD, target off or hold-off
     - CLK_STOP (clocks stopped again), ISO_EN, SAVE without a save,
       POWEROFF, OFF
   * - ISO_OFF, RESET or RESTORE, target off
     - the power-up completes to NORMAL, then the power-down starts
   * - FAULT, target off
     - OFF

A cancelled power-up keeps an earlier valid save, because the retention
state was never overwritten.

Retention and SRAM pins
~~~~~~~~~~~~~~~~~~~~~~~

One save-valid flag per domain is set in SAVE with RET_EN and cleared by
RESTORE, by a power-down without RET_EN, by FAULT and by an unwind from
SAVE. RESTORE runs after the reset release, so the restored values are not
overwritten by the reset. ``ret_save_o`` and ``ret_restore_o`` are each 1
for exactly 2 cycles. ``sram_pm_o`` changes only at the entries to SAVE,
ISO_OFF, FAULT and the unwind to ISO_OFF, and holds its value through OFF.

Events
~~~~~~

.. list-table::
   :header-rows: 1

   * - Output
     - Pulse when
   * - ``done_evt_o``
     - the state enters NORMAL or OFF from another state, except the return
       to NORMAL after an unforced deny (PD_DONE)
   * - ``deny_evt_o``
     - ``q_denied_i`` in QUIESCE (PD_ERR.deny)
   * - ``timeout_evt_o``
     - entry to FAULT, including a FAULT that fails again while it waits for
       open chains (PD_ERR.timeout)

Scheduler
---------

Request sources
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Source
     - ``req_src_e``
     - Port
   * - firmware (PD_REQ_SET, PD_REQ_CLR)
     - REQ_FW
     - ``fw_req_i``, ``fw_rsp_o``
   * - boot and system mode (shp_aon_ctl)
     - ``aon_src_i`` (REQ_BOOT or REQ_MODE)
     - ``aon_req_i``, ``aon_rsp_o``
   * - hot shutdown (shp_therm)
     - REQ_HOT
     - ``hot_shutdown_i``

A request (``pd_req_t``) is held with ``valid`` 1 until the scheduler
answers with ``done`` 1 for one cycle and ``accepted``. The requester drops
``valid`` in the cycle after ``done``. The candidate target is:

- ``exact`` 1: ``mask`` with ``power_off`` 0, ``~mask`` with ``power_off``
  1;
- ``exact`` 0: the current target with the mask bits cleared
  (``power_off`` 1) or set (``power_off`` 0).

The rising edge of ``hot_shutdown_i`` creates one internal request with
source REQ_HOT and the candidate all off.

Arbitration
~~~~~~~~~~~

The pipeline holds one request at a time, because every stage reads the
target that the request before it may change. A new request is taken when
the pipeline and the response cycle are empty. Among waiting requests the
hot shutdown goes first, then firmware and shp_aon_ctl alternate
round-robin, firmware first after reset. A hot request does not go twice
in a row while another request waits, so a toggling ``hot_shutdown_i``
cannot starve the other ports. A request that loses waits, holding
``valid``, and is checked against the target left by the winner. A held
request is therefore answered at most 15 cycles after ``valid`` rises.

While ``hot_shutdown_i`` is 1, firmware and shp_aon_ctl requests still pass
the pipeline but are refused (``accepted`` 0) and reported as PD_ERR.state
with their source.

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
   * - t
     - source picked, candidate target formed and registered
   * - t+1
     - parent check on the candidate, registered
   * - t+2
     - valid-state match, registered into the target, the response and the
       error event
   * - t+3
     - ``target_o`` holds the new target, ``done`` is 1
   * - t+4
     - the next request can be picked

The parent check fails when some domain is on in the candidate while one of
its parents is off. The state match fails when the candidate matches no row
of the valid power state table (``PSTATE_ROWS``). The SYSTEM_OFF row counts
only for REQ_MODE and REQ_HOT, so firmware and boot can never reach it. A
request that fails is dropped whole: the target does not change and
``accepted`` is 0. An empty or unchanged request that passes is accepted.

Error events
~~~~~~~~~~~~

``err_evt_o`` pulses with ``err_o`` (one event a cycle):

.. list-table::
   :header-rows: 1

   * - Event
     - Fields
   * - request fails the parent check
     - ``dep`` 1, ``src`` of the request, ``domain`` the lowest index that is
       on with a parent off
   * - request fails the state match, or is refused during a hot shutdown
     - ``state`` 1, ``src`` of the request, ``domain`` 31
   * - a domain with its target on becomes held off
     - ``dep`` 1, ``src`` of the last accepted request, ``domain`` the held
       domain

A request error is reported at t+3. Held-off reports wait for a cycle
without a request error and leave lowest index first. ``deny`` and
``timeout`` are 0 here: they come from the domain controllers.

Dependency order
~~~~~~~~~~~~~~~~

``children_off_o[d]`` is 1 when every child of ``d`` is OFF or FAULT, and
``parents_normal_o[d]`` when every parent of ``d`` is NORMAL. Both are
registered from ``state_i``, so they lag the states by one cycle. A domain
with no children or no parents reads 1. Together with the controller rules
this gives:

- children before parents on the way down (a parent leaves NORMAL only when
  its children are OFF or FAULT);
- parents before children on the way up at isolation release. The ramp
  itself is not ordered, so a child may ramp beside its parent.

Rush tokens
~~~~~~~~~~~

A domain needs a token when its target is on, it is not held off, and it is
in OFF, or in FAULT with a retry pending. A retry is pending for a domain
once an accepted request names it on (``exact`` 1 with its bit on, or
``exact`` 0, ``power_off`` 0 with its mask bit) and until it gets a token or
its target turns off.

- Tokens in use are the ``token_o`` bits that are 1. A new grant is made
  only while that count is below the limit, at most one grant a cycle. The
  limit is ``rush_limit_i``, and any value above 4 is taken as 4. A limit of
  0 stops new grants. Lowering the limit never takes a token back.
- Grants go in arrival order. A domain arrives in the cycle its need appears
  and leaves the queue on its grant or when the need goes. Domains that
  arrive in the same cycle are ordered by level (NOC first) and then by
  index. A domain that arrives and wins gets its token in that same cycle's
  grant, visible in ``token_o`` one cycle after the target changes.
- ``token_o[d]`` stays 1 until ``token_hold_i[d]`` has risen and fallen, or
  until, before it has risen, the target of ``d`` is off or ``d`` is held
  off.
- A power-down needs no token.

With every domain asked on together (the boot request ALL_ON), NOC and the
three lowest cluster memories get the first four tokens in four consecutive
cycles, and the 24 domains ramp in 6 waves with never more than 4 ramping.
A waiting domain is passed by at most ceil((N-1)/RUSH_LIMIT) token holds.

Hold-off after a fault
~~~~~~~~~~~~~~~~~~~~~~

``hold_off_o[d]`` is 1 when some ancestor of ``d`` (parent, parent of a
parent, and so on) is in FAULT, one cycle after the state. A held-off domain
in OFF stays there, one that is powering up before ISO_OFF returns to OFF,
and it needs no token. The release chain in shp_rst skips it because its
``powering_up_o`` is 0. The scheduler reports PD_ERR.dep once for each held
domain whose target is on (at the rise of hold-off with target on). When the
ancestor leaves FAULT, on a retry, hold-off drops and the domain starts
again on its own if its target is still on.

Hot shutdown
~~~~~~~~~~~~

At the rise of ``hot_shutdown_i`` the scheduler queues the REQ_HOT request,
which is accepted through the SYSTEM_OFF row, so every target turns off.
``force_o`` is 1 on every domain from the cycle after ``hot_shutdown_i``
rises until the cycle after it falls. ``hot_shutdown_done_o`` is 1 while
``hot_shutdown_i`` is 1, the hot request has been applied and every domain
is OFF or FAULT, one cycle after the states.

Boot and system mode
~~~~~~~~~~~~~~~~~~~~

Boot asks for ALL_ON with ``exact`` 1, which always passes. The OTP list
then arrives as an ordinary power-down request from the boot source
(``exact`` 0), and an invalid list only raises PD_ERR with REQ_BOOT. System
mode entry and exit send their targets with ``exact`` 1 from REQ_MODE.

Budgets
-------

Power-up is counted from the setup cycle of the PD_REQ_CLR write (cycle 0,
PSEL 1 and PENABLE 0) to the first cycle PD_STAT reads NORMAL, for one
domain with nothing else pending, its parents NORMAL and no valid save.
Figures for shp_regs, shp_rst and shp_clkgen are those of their own
sections. REF is a domain clock on the 100 MHz reference with ``sys_clk`` at
450 MHz, PLL is a domain clock on its PLL at about the ``sys_clk`` rate.

.. list-table::
   :header-rows: 1

   * - Step
     - PLL
     - REF
   * - APB setup and access, request to the scheduler
     - 3
     - 3
   * - scheduler pipeline to ``target_o``
     - 3
     - 3
   * - token grant
     - 1
     - 1
   * - controller to TRICKLE, trickle enable high
     - 1
     - 1
   * - trickle ack synchronizer and step to MAIN
     - 3
     - 3
   * - main ack synchronizer and step to WTGOOD
     - 3
     - 3
   * - power-good count
     - PWRGOOD_CNT
     - PWRGOOD_CNT
   * - ISO_OFF, clocks already running
     - 1
     - 1
   * - reset release of a single domain
     - 6
     - 13
   * - step to NORMAL
     - 1
     - 1
   * - overhead, budget 48
     - 22
     - 29

The switch ack times are counted from the enable rise to the ack rise. The
clock restart (shp_clkgen, about 6 cycles on PLL and 17 on REF) overlaps the
power-good count. With PWRGOOD_CNT below the restart time the difference is
added, at most 17 cycles, which still closes at 46. A power-up with a valid
save adds the RESTORE steps, two clock handshakes and 2 cycles (about 14 on
PLL and 36 on REF), and is not covered by the budget on REF.

Power-down is counted from the setup cycle of the PD_REQ_SET write to the
first cycle PD_STAT reads OFF, children already OFF. The quiesce time is
from the fall of QREQn to the fall of QACCEPTn at the device.

.. list-table::
   :header-rows: 1

   * - Step
     - PLL
     - REF
   * - APB and scheduler, to ``target_o``
     - 6
     - 6
   * - controller to QUIESCE
     - 1
     - 1
   * - shp_lpi drops QREQn
     - 1
     - 1
   * - device quiesce time
     - Q
     - Q
   * - slices gated from QACCEPTn, ``clk_stopped_i`` (shp_clkgen), step to
       ISO_EN
     - 7
     - 18
   * - ISO_EN, SAVE with a retention save, POWEROFF
     - 4
     - 4
   * - overhead, budget 32
     - 19
     - 30

``q_stopped_i`` arrives 2 to 3 cycles after QACCEPTn falls and overlaps the
clock stop. The figures assume the gate closes within 3 periods of the slice
source after QACCEPTn falls, as shp_clkgen specifies.

Ports
-----

shp_pd_ctl
~~~~~~~~~~

Parameter ``HasRetention`` (default 1): 0 removes the retention save and
restore of the domain.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``us_tick_i``
     - in
     - microsecond tick in ``sys_clk``, one cycle
   * - ``target_on_i``, ``token_i``, ``children_off_i``,
       ``parents_normal_i``, ``hold_off_i``, ``force_i``
     - in
     - from the scheduler, levels
   * - ``pwrgood_cnt_i``, ``sw_timeout_us_i``, ``deny_backoff_i``,
       ``ret_en_i``, ``sram_off_i``
     - in
     - PWRGOOD_CNT, SW_TIMEOUT, DENY_BACKOFF, RET_EN[d], SRAM_OFF[d]
   * - ``sw_trickle_ack_i``, ``sw_main_ack_i``
     - in
     - switch chain acks, asynchronous
   * - ``q_stopped_i``, ``q_denied_i``, ``q_running_i``
     - in
     - shp_lpi state of the domain's Q-Channel
   * - ``clk_stopped_i``, ``clk_running_i``
     - in
     - shp_clkgen, every clock of the domain gated or running
   * - ``rst_released_i``
     - in
     - shp_rst, every reset of the domain released
   * - ``state_o``
     - out
     - ``pd_state_e``, PD_STAT
   * - ``token_hold_o``, ``powering_up_o``
     - out
     - as above
   * - ``sw_trickle_en_o``, ``sw_main_en_o``, ``iso_en_o``,
       ``ret_save_o``, ``ret_restore_o``, ``sram_pm_o``
     - out
     - domain pins
   * - ``q_stop_req_o``, ``clk_stop_req_o``, ``clk_stop_arm_o``,
       ``soft_rst_hold_o``
     - out
     - to shp_lpi, shp_clkgen and shp_rst
   * - ``done_evt_o``, ``deny_evt_o``, ``timeout_evt_o``
     - out
     - one-cycle events to shp_regs

shp_pd_sched
~~~~~~~~~~~~

Parameters ``NumDomains`` (24), ``Parents`` (``DOM_PARENTS``), ``Levels``
(``DOM_LEVEL``), ``NumRows`` (5), ``Rows`` (``PSTATE_ROWS``) and
``SystemOffRow`` (4). Every per-domain port is ``NumDomains`` bits wide, and
only the low ``NumDomains`` bits of a request mask are used.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``fw_req_i``, ``fw_rsp_o``
     - in, out
     - firmware request and response
   * - ``aon_req_i``, ``aon_src_i``, ``aon_rsp_o``
     - in, out
     - shp_aon_ctl request, its source and response
   * - ``hot_shutdown_i``, ``hot_shutdown_done_o``
     - in, out
     - hot shutdown level and its completion
   * - ``rush_limit_i``
     - in
     - RUSH_LIMIT
   * - ``state_i``, ``token_hold_i``
     - in
     - from the domain controllers
   * - ``target_o``, ``token_o``, ``children_off_o``, ``parents_normal_o``,
       ``hold_off_o``, ``force_o``
     - out
     - to the domain controllers, registered
   * - ``err_evt_o``, ``err_o``
     - out
     - PD_ERR event

Formal checks
-------------

The harness builds the scheduler with four domain controllers: a root
(level 0), two children of the root (level 1) and one domain on the first
child and the root (level 2). The rows are all on, root on, and all off
(SYSTEM_OFF). PWRGOOD_CNT is 3, and every other controller input (switch
acks, Q-Channel, clock and reset answers, requests, RUSH_LIMIT,
``hot_shutdown_i``) is free. Every property is also a concurrent assertion
in the RTL.

.. list-table::
   :header-rows: 1

   * - Property
     - Engine
     - Result
   * - shutdown order: clock stop only after the quiesce ack, isolation only
       with clocks stopped, save only while isolated, main switch off only
       isolated with reset held and clocks stopped, trickle off after main
     - PDR
     - proved, unbounded
   * - power-up order: isolation off only after PWRGOOD_CNT cycles with the
       main ack seen, reset released only with isolation off and clocks
       running, main only with trickle
     - PDR
     - proved, unbounded
   * - no domain out of isolation unless every parent is NORMAL
     - PDR
     - proved, unbounded
   * - one grant a cycle, only below the limit of that cycle, every ramping
       domain holds a token (RUSH_LIMIT free)
     - PDR
     - proved, unbounded
   * - at most 2 tokens and 2 domains ramping with RUSH_LIMIT held at 2
     - PDR
     - proved, unbounded
   * - a request held by its port is answered within 15 cycles (14 fails)
     - PDR
     - proved, unbounded
   * - reachability of NORMAL, OFF after NORMAL, FAULT and three domains
       ramping
     - smtbmc cover
     - all reached within 22 steps

Not proved: that a domain reaches its target within a bound once the models
answer within 4 cycles. The request bound above covers the scheduler's
answer only.
