Clock generator (shp_clkgen)
============================

shp_clkgen makes the 40 generated clocks from six sources: the ring
oscillator after its pre-divider (RO), the reference (REF) and PLL0 to PLL3.
Each generated clock has its own slice, built from three stages in a row:

- a glitch-free mux over the six sources,
- an integer divider from 1 to 64,
- a clock gate for the clock-stop handshake and the thermal throttle.

The mux output is called the slice's undivided clock. The divider, the gate
and every handshake of the gate run on it. The choice of source and divider
is made on ``sys_clk`` by a small sequencer per slice, and the source-side
halves of the mux run on their own source clocks.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - clock
     - meaning
   * - ``ro_div_i`` / ``ro_div_reloaded_o``
     - ``ref_clk``
     - pre-divider setting, and 1 while the running value equals it
   * - ``ro_div_clk_o``
     - clock
     - RO after the pre-divider, to the slices and the RO meter
   * - ``cold_rst_i`` / ``clk_boot_done_o``
     - ``ref_clk``
     - cold reset in progress, and every slice back at its boot setting
   * - ``cfg_i``
     - ``sys_clk``
     - CLK_CFG write pulse with slice, source and divider, and FAILOVER_DIV
   * - ``slice_stat_o``, ``mon_mask_o``
     - ``sys_clk``
     - per-slice status and monitor mask
   * - ``src_fail_i``, ``gen_fail_i``
     - ``sys_clk`` (``SRC_REF`` bit from the RO domain)
     - failover requests from shp_clkmon
   * - ``park_i``, ``compute_pll_sel_i``
     - ``sys_clk``
     - DVFS park on REF, and the active PLL of the COMPUTE pair
   * - ``throttle_i``
     - ``sys_clk``
     - thermal throttle of the COMPUTE slices
   * - ``clk_stop_req_i``, ``clk_stop_arm_i``
     - ``sys_clk``
     - per-domain stop request and quiesce arm from shp_pd_ctl
   * - ``dev_qacceptn_i``
     - device
     - per-domain QACCEPTn, used while armed
   * - ``clk_stopped_o``, ``clk_running_o``
     - ``sys_clk``
     - every clock of the domain gated, or every clock running
   * - ``gen_clk_o``
     - clocks
     - the 40 generated clocks

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - logic
     - clock
     - reset
   * - RO pre-divider
     - ``ro_clk_i``
     - ``aon_rst_ni`` through ``shp_rst_sync`` in ``ro_clk_i``
   * - mux leg of source *s* (request synchronizer, leg status)
     - source *s*
     - ``aon_rst_ni`` through one ``shp_rst_sync`` per source
   * - divider, gate enable, stop and throttle synchronizers
     - the slice's undivided clock
     - ``aon_rst_ni`` through the slice's own ``shp_rst_sync``
   * - dead-source timers
     - ``ref_clk_i``, and ``ro_div_clk_o`` for the REF leg
     - ``aon_rst_ni`` through ``shp_rst_sync``
   * - sequencer, per-slice source and divider settings
     - ``sys_clk_i``
     - ``aon_rst_ni`` through ``shp_rst_sync`` in ``sys_clk_i``
   * - ``slice_stat_o``, ``mon_mask_o``, ``clk_stopped_o``,
       ``clk_running_o``
     - ``sys_clk_i``
     - ``core_rst_ni``

The sequencer keeps its state through a cold reset because a live mux must
never be reset. While the sequencer itself is in reset, the RO leg is
requested directly from its reset, because the sequencer of SYS runs on the
clock that this request starts. A reset of ``sys_clk`` alone
(``core_rst_ni``) clears only the
status outputs, which show the true state again two cycles after release.
A warm reset does not reach shp_clkgen.

RO pre-divider
--------------

The pre-divider is the only logic on ``ro_clk_i``. It is a 6-bit counter
with a registered output, and for a divider of 1 the RO passes through a
clock gate instead. Its output ``ro_div_clk_o`` is the RO source of every
slice and of the RO meter.

- ``aon_rst_ni`` sets the divider to 32 (RO_DIV_BOOT).
- ``ro_div_i`` (``ref_clk``, 1 to 64) is synchronized into ``ro_clk_i``. A new
  value is taken only at the reload point, the last RO cycle of an output
  period, and only when the synchronized value has been the same for two RO
  cycles. Values 0 and above 64 are ignored.
- ``ro_div_reloaded_o`` (``ref_clk`` level) is 1 while the running divider,
  synchronized back into ``ref_clk``, equals ``ro_div_i``. After a change of
  ``ro_div_i`` it rises within one output period plus about 6 ``ref_clk``
  cycles.

The duty cycle follows the slice divider below.

Source selection
----------------

Each slice has a source and divider setting, written by ``cfg_i.cfg_we``
with ``cfg_idx``. Every setting resets to RO with divider 1. shp_regs has
already refused a divider outside 1 to 64 and a source that the slice's rail
does not own (``shp_pkg::rail_owns_src``). shp_clkgen does not check the rail
again.

The target of each slice is chosen on ``sys_clk`` in this order:

.. list-table::
   :header-rows: 1

   * - priority
     - condition
     - source
     - divider
   * - 1
     - failover: ``src_fail_i`` of the source chosen by rows 2 to 4, or
       ``gen_fail_i[c]``
     - RO, or REF when ``src_fail_i[SRC_RO]`` is 1
     - ``cfg_i.failover_div``
   * - 2
     - cold reset (``cold_rst_i``, synchronized)
     - RO
     - 1
   * - 3
     - ``park_i[c]``
     - REF
     - the CLK_CFG divider
   * - 4
     - otherwise
     - the CLK_CFG source
     - the CLK_CFG divider

On a COMPUTE slice, a setting of PLL0 or PLL1 means the active PLL of the
pair: PLL0 when ``compute_pll_sel_i`` is 0 and PLL1 when it is 1. When
``compute_pll_sel_i`` changes, every such slice switches to the other PLL
through the glitch-free mux. A divider of 0 in ``failover_div`` acts as 1
and a value above 64 acts as 64.

``src_fail_i[SRC_REF]`` comes from the RO domain of shp_clkmon and is
synchronized into ``sys_clk`` here. The other ``src_fail_i`` bits and
``gen_fail_i`` are ``sys_clk`` flops. A failover holds while the flag is 1
and the slice returns to its setting when firmware clears the flag.

Source switch
-------------

The mux has one leg per source. A leg has a request synchronizer of two
flops in the source clock, a clock gate (``shp_clk_gate`` inside
``shp_clk_mux_gate``) and a copy flop on the falling edge of the source that
records what the gate's latch holds. Each leg reports two flags, both
synchronized into ``sys_clk``:

- *up*: the synchronizer output is 1.
- *on*: up, or the latch still holds a 1.

The synchronizer samples the request ANDed with "no other leg is on", where
a killed leg (see below) does not count. The mux output is the OR of the
legs.

The sequencer requests one leg at a time. A switch from source A to
source B runs like this:

#. The sequencer drops the request of A and raises the request of B in the
   same ``sys_clk`` cycle.
#. A's synchronizer sees the drop after two A edges. Its gate closes at
   the next low phase of A, so A's last pulse is whole, and A reads off on
   that falling edge.
#. B's synchronizer sees A off after two B edges. B's gate opens at the
   next low phase of B and the first B pulse follows.
#. The switch ends when the sequencer sees B up and no other leg on.

After the last falling edge of A, the output stays low for at most three B
periods, plus one B period when the synchronizer resolves late. Before
that, A keeps running for two to three A periods after the request drops,
so the mux gap is at most four periods of the new source. The divided
clock also finishes its current period, so the gap of a generated clock is
at most four new-source periods plus one divided period.

A new target (a CLK_CFG write, a park, a failover or a change of
``compute_pll_sel_i``) is kept as the target and applied as follows. In
every case the target leg must read off or be cleared.

- With no switch in flight, it is requested once no dropped leg is still
  on.
- During a switch whose new leg has not been seen up, it is requested at
  once and the switch is abandoned.
- During a switch whose new leg is up, it waits for the switch to end.

A leg that is dropped before it has been seen up is cleared in the same
cycle (see below), because its synchronizer may hold a request that has
not yet reached its output. A leg that has been dropped is not requested
again until it reads off, because a request that falls and rises again
within two source edges can leave a hole in the synchronizer. A switch to a
source that never starts leaves the output low until the target changes,
normally by a failover.

Leaving a dead source
---------------------

A leg whose request has dropped but which still reads on is a lingering
leg. While a leg lingers the sequencer runs a timer, which restarts
whenever another leg starts to linger.

- **Clear.** When the source's ``src_fail_i`` bit is 1, or at the first
  timeout, the sequencer clears the leg: the leg's synchronizer is reset
  asynchronously, which forces the enable into its gate to 0. The gate's
  latch is open only while the source is low, so the clear takes effect at
  the next low phase and a clock that still toggles is never cut mid-pulse.
  A source stopped low is cleared at once.
- **Kill.** At the second timeout the sequencer kills the leg: the source
  clock into the gate is forced low. This ends a high phase that has lasted
  at least the difference of the two timeouts, and then the latch takes the
  cleared enable. A killed leg no longer blocks the other legs.
- **Release.** Clear and kill drop when the leg reads down and either it is
  not requested and reads off (the source came back and its latch has
  dropped), or it is requested again while every other leg is off or
  killed.

The slowest legal source is RO/64 of a 1 GHz RO, 15.6 MHz (64 ns period).
Three of its periods are 192 ns. The timers are:

.. list-table::
   :header-rows: 1

   * - lingering leg
     - timer clock
     - first timeout (clear)
     - second timeout (kill)
   * - RO, PLL0..3
     - ``ref_clk_i``
     - 32 cycles (320 ns)
     - 64 cycles (640 ns)
   * - REF
     - ``ro_div_clk_o``
     - 256 cycles
     - 512 cycles

The timer start crosses into the timer clock through two flops and the
result returns through two ``sys_clk`` flops, so each timeout is longer than
shown by up to 3 timer cycles and 3 ``sys_clk`` cycles.

The REF leg is timed on the pre-divided RO because a timer on REF stops with
REF. 256 pre-divided RO cycles are at least 171 ns (RO at 1.5 GHz, divider
1), more than three REF periods plus the synchronizers, and 8.2 µs with the
1 GHz RO at the boot divider of 32. When more than one leg lingers, the REF
timer is used only if REF is the only lingering leg.

Divider
-------

The divider counts undivided clock cycles. For a divider N from 2 to 64
the output is a registered flop, high for floor(N/2) undivided cycles and
low for ceil(N/2) cycles from the start of each period. An odd N therefore
has a duty cycle of (N-1)/(2N), for example 1/3 at N = 3 and 31/63 at
N = 63. For N = 1 the undivided clock passes through a clock gate with its
own duty cycle.

- The sequencer's divider crosses into the undivided clock through two
  flops per bit. The divider takes it only at the reload point, the end of
  its current output period, and only when it has been the same for two
  cycles.
- From N = 1 to N >= 2, the last undivided pulse still passes and the first
  divided period starts one undivided cycle later. From N >= 2 to N = 1, the
  output stays low for one extra undivided cycle after the divided period.
- The running divider returns to ``sys_clk`` the same way, and a divider
  change is in flight (busy) until it reads back as requested.

While the mux is switching, the undivided clock does not run and the
divider holds its count.

Clock gate and clock-stop handshake
-----------------------------------

The gate closes and opens only while the divided clock is low, and its
enable changes only on undivided edges where the divided clock stays or goes
low. Every domain slice syncs three domain signals into its undivided clock
through two flops each: ``clk_stop_req_i[d]`` (reset value 1),
``clk_stop_arm_i[d]`` and ``dev_qacceptn_i[d]`` (reset value 1). The slice
stops when

``stop = clk_stop_req | (clk_stop_arm & !dev_qacceptn)``

so the gate closes on the device's accept while pd_ctl is in QUIESCE,
without waiting for ``clk_stop_req``.

- **Stop.** On the first undivided edge after ``stop`` is synchronized, the
  enable goes low. If the divided clock is high at that edge, the divided
  period ends early: the output falls on that edge, after a high phase of at
  least one undivided period. The counter is set to its reload point.
- **Run.** On the first undivided edge after ``stop`` falls, the enable
  rises while the divided clock is low. One undivided cycle later the
  divider starts a new period with a rising edge.

Latency, in periods of the undivided clock: the last pulse starts at most 3
periods after ``stop`` rises, and the slice reports gated one period later.
After ``stop`` falls the first pulse starts within 4 periods, or 5 for a
divider of 1, and the slice reports running 3 periods after ``stop`` falls.

``clk_stopped_o[d]`` is 1 when every slice of domain d reports gated and
``clk_running_o[d]`` is 1 when every slice of d reports running. The slice
flag passes a two-flop synchronizer and two registers, so the outputs follow
it after three to four ``sys_clk`` cycles. While the slices of a domain
disagree, both outputs are 0.

SYS (0) and OBS (39) belong to no domain and are never gated. Every
domain slice starts gated, because ``clk_stop_req_i`` resets to 1, and runs
once its domain powers up.

Thermal throttle
----------------

On every COMPUTE slice (1 to 16) ``throttle_i`` is synchronized into the
undivided clock through two flops. While it is 1 the gate swallows one
divided pulse of every two: the enable is updated once per divided period,
at the edge where the divided clock falls (at every edge for N = 1), and
alternates between closed and open, starting closed. The first swallowed
pulse is the first divided rising edge after that update, so it comes at
most 3 undivided periods plus one divided period after ``throttle_i``
rises. The pattern stops, with the gate open, at the first update after
``throttle_i`` falls. A stop takes priority over the throttle, and the
throttle does not change the gated or running flags.

Resets
------

- **POR and brownout** (``aon_rst_ni``): every slice starts on RO with
  divider 1, the RO leg on and the others off. The pre-divider starts at 32.
  The domain slices start gated. The assertion of ``aon_rst_ni`` is
  asynchronous and may cut a pulse, but everything that uses the clocks is
  in reset too.
- **Cold reset** (``cold_rst_i``, ``ref_clk`` level): the settings of every
  slice return to RO with divider 1, writes are ignored while it lasts, and
  park no longer applies. Each slice moves through the normal switch and
  divider change. ``clk_boot_done_o`` (``ref_clk`` level) is 1 while the cold
  reset is seen on ``sys_clk`` and every slice runs RO with divider 1 with
  no switch or divider change in flight. A slice held on failover keeps
  ``clk_boot_done_o`` low. The gates follow ``clk_stop_req_i`` as always.
- **Warm reset** changes nothing here.

Status
------

``slice_stat_o[c]`` and ``mon_mask_o[c]`` are ``sys_clk`` registers, one
cycle after the sequencer.

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``src``
     - the leg the sequencer has requested, with the compute pair resolved
       to PLL0 or PLL1
   * - ``div``
     - the running divider as read back from the undivided clock
   * - ``busy``
     - the target differs from the requested leg or divider, a switch is in
       flight, a leg lingers, or the divider has not yet read back as
       requested
   * - ``failover``
     - the target comes from row 1 of the priority table
   * - ``parked``
     - the target comes from row 3. It changes in the same cycle as the
       target, so when ``park_i`` drops, ``busy`` rises in the cycle that
       ``parked`` falls
   * - ``gated``
     - the slice's gated flag, synchronized

``mon_mask_o[c]`` is ``parked | busy | gated | failover``, and on a COMPUTE
slice also ``throttle_i``, because a throttled clock counts half its rate.

Minimum pulse width
-------------------

No generated clock and no ``ro_div_clk_o`` carries a high or low phase
shorter than half the period of the faster source involved, in any switch,
divider change, stop, run, throttle or failover, and in a cold reset. The
only exceptions are the assertion of ``aon_rst_ni`` and a kill, which cuts
only a high phase longer than the difference of the two timeouts (320 ns on
the reference, 256 pre-divided RO cycles for REF). This assumes that a
source which toggles holds each level for at least half its own period.

Formal check
------------

The harness in ``formal/clk`` builds one slice at two sources (RO leg and
REF leg) from the unit's own modules: the sequencer, both timers, the mux
and the divider with its gate. The two source clocks and the sequencer
clock are free inputs. A step is one tick of the global formal clock, and a
monitor on that clock counts how many steps each signal has held its level.
The assumptions are:

- source 0 holds each level for at least 2 steps and source 1 for at least
  3, the sequencer clock for at least 1, and each may stay at one level for
  ever and resume later,
- both sources are low while the reset is asserted (the first 2 steps),
- the target, divider (1 to 3), loss flags, stop and throttle are free at
  every sequencer edge, so a loss flag may also come for a live source,
- the timers are shortened to 1 and 2 timer cycles.

The assertions are that every level of the mux output and of the divided and
gated output lasts at least 2 steps, the shorter of the two source half
periods. The bounded check runs to 60 steps. A switch to REF completes by
step 50, a kill is reached by step 44 and a divided output by step 39
(cover runs), so the depth covers a full switch and a dead-source exit but
not every long sequence of them.

Known limitations
-----------------

- The sequencer runs on ``sys_clk``. While SYS itself switches, ``sys_clk``
  pauses for the mux gap and the switch completes in the source domains
  without it. If the source under SYS stops, ``sys_clk`` stops with it and
  no failover of SYS can happen until an ``aon_rst_ni`` reset.
- The kill relies on a source stuck high for the whole second timeout. A
  source that toggles far below the slowest legal frequency can still have
  a long high phase cut, never a short one.
- A clear reaches the gate's enable asynchronously. On a source that still
  runs (a loss flag for a live source, a timeout on a source slower than
  legal, or an abandoned switch) the enable can therefore change close to a
  rising edge, which the latch must tolerate. This is the accepted cost of
  leaving a dead source without its own clock.
