Low-power interfaces (shp_lpi)
==============================

shp_lpi holds one Q-Channel controller per power domain (24) and the eight
cluster P-Channel ports. Every controller is the same small state machine
on sys_clk, reset by ``core_rst_n``. The device side of each channel runs in
the domain's own clock, so ``qacceptn_i``, ``qdeny_i`` and ``qactive_i``
pass a two-flop synchronizer (``shp_sync_2ff``) per bit before the state
machine reads them. ``qreqn_o`` comes straight from a flop.

The P-Channels are not built yet. ``preq_o`` is held low and ``pstate_o``
at 0, which is the protocol-idle state, and ``paccept_i``, ``pdeny_i`` and
``pactive_i`` are ignored. A cluster power-down therefore uses only its
Q-Channel.

Controller states
-----------------

The controller state is the AMBA Low Power Interface Q-Channel state, seen
from the controller's side with the synchronized device inputs.

.. list-table::
   :header-rows: 1

   * - State
     - ``qreqn_o``
     - Device inputs expected
     - Reported to shp_pd_ctl
   * - Q_RUN
     - 1
     - QACCEPTn 1, QDENY 0
     - ``q_running_o`` 1
   * - Q_REQUEST
     - 0
     - QACCEPTn 1, QDENY 0
     - none
   * - Q_STOPPED
     - 0
     - QACCEPTn 0, QDENY 0
     - ``q_stopped_o`` 1
   * - Q_EXIT
     - 1
     - QACCEPTn 0, QDENY 0
     - none
   * - Q_DENIED
     - 0
     - QACCEPTn 1, QDENY 1
     - ``q_denied_o`` 1 (one cycle)
   * - Q_CONTINUE
     - 1
     - QACCEPTn 1, QDENY 1
     - none

After ``core_rst_n`` the controller is in Q_STOPPED with ``qreqn_o`` low,
which matches a domain that starts OFF with its reset asserted.

A stop is wanted when any of ``q_stop_req_i`` (shp_pd_ctl),
``idle_req_i`` (IDLE mode, shp_aon_ctl) or ``warm_quiesce_req_i`` (warm
reset, shp_rst) is 1. A request is forced when ``force_i`` (hot shutdown or
warm reset, from shp_pd_sched) or ``warm_quiesce_req_i`` is 1.

Transitions
-----------

Each row is taken at a sys_clk edge. The first matching row wins. "Accept"
and "deny" mean the synchronized QACCEPTn is 0 and the synchronized QDENY
is 1.

.. list-table::
   :header-rows: 1

   * - From
     - Condition
     - To
   * - any but Q_STOPPED
     - ``rst_asserted_i`` 1
     - Q_STOPPED (follows the domain reset)
   * - Q_RUN
     - a stop is wanted and not blocked by an earlier deny
     - Q_REQUEST
   * - Q_REQUEST
     - accept
     - Q_STOPPED
   * - Q_REQUEST
     - deny
     - Q_DENIED
   * - Q_REQUEST
     - timeout expired and the request is forced
     - Q_STOPPED, forced
   * - Q_DENIED
     - always (one cycle)
     - Q_CONTINUE
   * - Q_CONTINUE
     - QDENY low
     - Q_RUN
   * - Q_CONTINUE
     - timeout expired and the request is forced
     - Q_STOPPED, forced
   * - Q_STOPPED
     - ``rst_asserted_i`` 0, no stop wanted, not forced
     - Q_EXIT
   * - Q_STOPPED, forced
     - ``rst_asserted_i`` 0 and no stop wanted
     - Q_REQUEST
   * - Q_EXIT
     - QACCEPTn high
     - Q_RUN

The forced flag of Q_STOPPED clears when the domain reset is seen
asserted, because the device then returns to its own Q_STOPPED with
QACCEPTn low. A forced stop that is withdrawn before any reset arrives
goes back to Q_REQUEST with ``qreqn_o`` still low, so the controller never
withdraws a request that the device has not answered.

A stop that becomes wanted during Q_EXIT waits for the exit to finish in
Q_RUN and is then requested.

Latency
-------

All figures are sys_clk edges.

- ``qreqn_o`` falls at the first edge that samples a wanted stop in Q_RUN,
  one cycle after shp_pd_ctl raises ``q_stop_req_o``.
- A change of a device input is sampled by the first synchronizer flop,
  reaches the state machine one edge later and changes the state at the
  third edge. ``q_stopped_o``, ``q_denied_o`` and ``q_running_o`` are
  decoded from the state flop, so they follow a device input after 2 to 3
  cycles.
- ``qreqn_o`` rises one edge after entering Q_DENIED, and at the first
  edge that finds Q_STOPPED with no stop wanted.
- ``rst_asserted_i`` moves the controller to Q_STOPPED at the next edge.

Deny
----

A deny always ends in Q_RUN by the protocol: Q_DENIED for one cycle with
``q_denied_o`` 1, then ``qreqn_o`` high in Q_CONTINUE until the device
drops QDENY.

- An unforced deny sets a block flag. The controller does not request
  again until every stop source has dropped, so shp_pd_ctl must withdraw
  ``q_stop_req_o`` and raise it again (after its DENY_BACKOFF) for a new
  attempt.
- A forced deny is retried at once: the controller passes through Q_RUN for
  one cycle and returns to Q_REQUEST.

Timeout
-------

A wait is timed on ``us_tick_i`` (one pulse per microsecond in sys_clk).
The timer is loaded with LPI_TIMEOUT (``lpi_timeout_us_i``) and counts
ticks while the controller is in Q_REQUEST, Q_DENIED, Q_CONTINUE or Q_EXIT,
and in Q_RUN while a request is pending. It reloads in Q_STOPPED and in
Q_RUN with nothing pending, so forced retries after a deny share one timer
and a device that denies for ever is still forced.

- The timer expires on the LPI_TIMEOUT-th tick after the wait began, so the
  wait lasts between LPI_TIMEOUT - 1 and LPI_TIMEOUT microseconds. A value
  of 0 behaves as 1.
- On expiry ``timeout_evt_o`` pulses once for that wait (LPI_ERR and the
  interrupt in shp_regs). An unforced request keeps waiting with
  ``qreqn_o`` low, because the protocol does not allow a request to be
  withdrawn.
- A forced request in Q_REQUEST or Q_CONTINUE whose timer has expired
  moves to Q_STOPPED with ``qreqn_o`` low and pulses ``forced_evt_o``
  (LPI_FORCED). This also happens at once when the force arrives after an
  unforced wait has already expired. From Q_CONTINUE this drives
  ``qreqn_o`` low while QDENY may still be high, which the protocol does not
  allow. It is accepted because the domain reset or power-off follows.
- A timeout in Q_EXIT is reported and the controller keeps waiting.

QACTIVE wake and IDLE
---------------------

``wake_o[d]`` is the synchronized QACTIVE while the controller is in
Q_STOPPED and the domain reset is released. shp_aon_ctl takes it as a wake
request. The controller does not leave Q_STOPPED on QACTIVE alone. It
leaves only when every stop source has dropped.

``idle_ack_o[d]`` is ``idle_req_i[d]`` and Q_STOPPED. IDLE mode itself is
built in shp_aon_ctl.

Warm-reset quiesce
------------------

``warm_quiesce_done_o`` is 1 when every domain with ``warm_quiesce_req_i``
set is in Q_STOPPED, forced or not. It is decoded from the state flops in
the same cycle, so it is 0 in the cycle a new domain is requested.

Reset behaviour
---------------

``core_rst_n`` puts every controller in Q_STOPPED with ``qreqn_o`` low
and clears its timer and flags. While ``rst_asserted_i[d]`` is 1 the
controller stays in Q_STOPPED and ignores the stop sources. After the
domain reset is released it moves to Q_EXIT only when no stop is wanted,
and reports Q_RUN once the device raises QACCEPTn.

Assertions
----------

Each controller checks, with the domain reset released:

- ``qreqn_o`` falls only from Q_RUN, or on a forced stop;
- ``qreqn_o`` rises only from Q_STOPPED (not forced) or Q_DENIED;
- Q_STOPPED is entered only on an accept, a forced timeout or a domain
  reset;
- Q_EXIT ends in Q_RUN only with QACCEPTn high;
- ``q_denied_o`` lasts exactly one cycle.
