Clock monitor (shp_clkmon)
==========================

The clock monitor measures 13 clocks against the reference clock and fails a
clock over when it stops or runs outside its limits. Each meter counts the
rising edges of its clock in a Gray counter that runs in the measured clock
(``shp_gray_sync``). The reference side samples that counter at the end of
every window and sends the difference to sys_clk, where the limits and the
failure state are kept. A separate watchdog on the
pre-divided ring oscillator detects the loss of the reference itself.

Meters
------

.. list-table::
   :header-rows: 1

   * - meter
     - measured clock
     - limits used
   * - 0
     - RO after its pre-divider (``ro_div_clk``)
     - ``cfg_i.meter[0].lo/hi``
   * - 1..4
     - PLL0..PLL3
     - ``pll_lo_i[k]``, ``pll_hi_i[k]`` (active OPP entry of the rail)
   * - 5..12
     - generated clocks ``MON_CLK[m-5]`` (SYS, CL0_CORE, CL7_CORE, NOC,
       MEMCTL, L2, HOST, MGMT_CPU)
     - on a PLL: the PLL's ``pll_lo_i/pll_hi_i``; on RO or REF: their own
       ``cfg_i.meter[m].lo/hi``

``cfg_i.meter[m].lo/hi`` of meters 1..4 are not used.

Windows and counts
------------------

A window is ``cfg_i.meter[m].window`` reference cycles long. Values below 32
act as 32. While ``cfg_i.enable[m]`` is 0 the meter keeps no window, and the
first window starts within three reference cycles of the enable rising. At
the end of each window the meter takes the number of rising edges of its
clock since the end of the previous window. Because the counter is sampled
through a two-flop synchronizer, a clock of frequency *f* reads
``f * window / 100 MHz`` plus or minus one. The count is 16 bits and wraps,
so ``f * window / 100 MHz`` must stay below 65536 (at most 4369 reference
cycles for the RO at 1.5 GHz).

The count reaches sys_clk as a toggle and held data. It is held for a whole
window, so a window must be longer than three sys_clk periods. The toggle
passes a two-flop synchronizer, and the failure state is updated on the third
sys_clk edge after the synchronized toggle changes (capture, scaling, check).
``stat_o.count[m]`` shows the raw count of the last window whether or not the
meter is masked.

``cfg_i.meter[m]`` (window and limits) may be written only while
``cfg_i.enable[m]`` is 0. The window is read in the reference clock without
synchronization.

Limits and the divider
----------------------

A generated clock on a PLL is compared as ``count * div`` against the PLL's
limits, where ``div`` and the source are taken from ``slice_stat_i`` of the
slice when its count arrives. The product is 23 bits wide and any product
above 65535 is above every limit. The PLL's limits are counts per window of
the PLL's own meter, so the generated clock's meter must be given the same
window as that PLL's meter. The product is exact only to within one divider
period, so the limits must allow ``div`` counts of margin. For COMPUTE slices
the source is the active PLL of the pair as reported in ``slice_stat_i``.

A generated clock on RO or REF is compared as ``count`` against its own
``lo`` and ``hi``.

Checks
------

For each unmasked result of an enabled meter, in this order:

- ``count == 0``: the clock is lost. The meter fails at once and
  ``stat_o.lost[m]`` is set.
- ``count * div < lo`` or ``count * div > hi`` (``div`` = 1 where no divider
  applies): the window is out of range. The meter fails when the previous
  checked window of the same meter was also out of range.
- otherwise the window is good and the out-of-range history is cleared.

A masked result, a result of a disabled meter and any result after the meter
is disabled clear the out-of-range history. A disabled meter never fails.
Disabling a meter does not clear a failure that is already recorded.

Masking
-------

Planned changes are masked so that they never reach CLK_FAIL.

.. list-table::
   :header-rows: 1

   * - meter
     - masked while
   * - 0
     - ``src_mask_i[SRC_RO]``
   * - 1..4
     - ``src_mask_i[SRC_PLL0 + k]``
   * - 5..12
     - ``gen_mask_i[MON_CLK[m-5]]`` (parked, switching, gated or failed
       over), or the slice runs on a PLL whose ``src_mask_i`` bit is 1

COMPUTE slices under the thermal throttle lose one pulse in two, so
shp_clkgen must also raise ``mon_mask_o`` for CL0_CORE and CL7_CORE while the
throttle is applied.

The mask is combined in sys_clk, registered and synchronized into the
reference clock, where it is sampled every cycle. A window during which the
synchronized mask was 1 at any time is masked, and so are the next two full
windows. The first checked window therefore starts at least two full
windows after the mask drops. The mask must rise no later than the change
it covers.

Failure outputs and clear
-------------------------

All of these are sys_clk registers reset by ``core_rst_ni``.

.. list-table::
   :header-rows: 1

   * - output
     - meaning
   * - ``stat_o.fail[m]``
     - level, set by a lost or out-of-range meter, held until
       ``cfg_i.fail_clr[m]``
   * - ``stat_o.fail_evt[m]``
     - one sys_clk cycle when a failure is recorded while ``fail[m]`` is 0,
       or in the cycle of its clear
   * - ``stat_o.lost[m]``
     - level, the failure was a lost clock, cleared with ``fail[m]``
   * - ``stat_o.count[m]``
     - raw count of the last window
   * - ``src_fail_o[s]``
     - ``fail`` of meter 0 for ``SRC_RO`` and of meters 1..4 for
       ``SRC_PLL0..3``, the REF-loss flag for ``SRC_REF`` (see below)
   * - ``gen_fail_o[c]``
     - ``fail`` of the meter of monitored clock ``c``, 0 for every other
       clock

A failure seen in the same cycle as its clear wins, so the bit stays set.
After a clear the failed-over slice returns to its source, which raises its
mask, so the meter is checked again only two full windows after the switch
ends. ``src_fail_o`` (other than ``SRC_REF``) and ``gen_fail_o`` are
sys_clk flops, and shp_clkgen synchronizes them into each slice's own clock.

Loss of the reference
---------------------

The meters stop when the reference stops, so the reference is watched from
the ring oscillator side. A reference-clock flop toggles every 32 reference
cycles. Its level is synchronized into ``ro_div_clk_i`` and a 10-bit counter
in that clock restarts on every change. When the counter reaches 1023 without
a change, the REF-loss flag is set. With the RO pre-divided to at most
1.5 GHz a live reference changes the toggle every 480 RO cycles at most, so
the margin is twice. The detection time is 1024 pre-divided RO periods plus
up to 640 ns.

``src_fail_o[SRC_REF]`` is driven straight from the REF-loss flop in the
``ro_div_clk_i`` domain and is not passed through sys_clk, because sys_clk
may itself be running on the reference. shp_clkgen must synchronize this bit
from the RO domain.

The flag is held until firmware clears it with CLK_FAIL bit 13
(``cfg_i.ref_fail_clr``), carried into the RO domain by a pulse synchronizer.
A clear that arrives while the previous one is still crossing is dropped. If
the reference is still missing, the flag is set again 1024 RO periods later.
A copy synchronized into sys_clk is reported as ``stat_o.ref_fail``, and its
rising edge as ``stat_o.ref_fail_evt``, which sets CLK_FAIL bit 13 and the
CLK_FAIL interrupt.

Resets
------

The reference side runs on ``aon_rst_ni``. Each measured clock resets its
counter through its own ``shp_rst_sync`` from ``aon_rst_ni``, so a clock that
is stopped at reset keeps its counter at 0 and reads lost. The sys_clk side
runs on ``core_rst_ni``. A reset of sys_clk alone clears every failure and
out-of-range history. The windows, the mask holds and the REF-loss flag are
on ``aon_rst_ni`` and are kept, and checking resumes with the next window
result after the reset ends.
