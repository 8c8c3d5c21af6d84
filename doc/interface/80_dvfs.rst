DVFS (shp_dvfs)
===============

shp_dvfs moves the three voltage rails between their operating points (OPPs).
Each rail has its own controller and its own state machine, so COMPUTE, NOC
and SOC can be in transition at the same time. A controller owns its rail's
regulator port and the PLLs of the rail (PLL0 and PLL1 for COMPUTE, PLL2 for
NOC, PLL3 for SOC). It never changes the voltage below what the frequency
running on the rail needs: a raise changes the voltage first and the
frequency second, a lower does the reverse.

The unit runs on sys_clk and is reset by ``core_rst_n``. ``pll_lock_i`` and
``vreg_ack_i`` are synchronized with a two-flop synchronizer, so a change of
either is acted on two or three sys_clk cycles after it happens.

OPP entries
-----------

Every rail has eight entries in ``cfg_i.table_entry[rail][opp]``, held in the
register block. An entry contains:

.. list-table::
   :header-rows: 1

   * - field
     - width
     - meaning
   * - ``vcode``
     - 8
     - regulator code sent with the request
   * - ``pll.refdiv``, ``pll.fbdiv``, ``pll.postdiv``
     - 6, 12, 3
     - PLL configuration, f = REF * fbdiv / refdiv / postdiv
   * - ``mon_lo``, ``mon_hi``
     - 16 each
     - limits of the rail PLL's meter while this entry runs on it

The controller orders operations by the entry index, so a table must be
non-decreasing in both ``vcode`` and frequency from entry 0 to entry 7, and a
higher code must mean a higher voltage. An entry is read when a transition
starts and the values are kept until it ends, so a table write during a
transition affects the next one only. A PLL keeps the meter limits of the
entry it was configured with, whatever is written to the table later.

Reset table
-----------

The reset contents are the constant ``OPP_TABLE_RESET`` of ``shp_dvfs_pkg``.
All entries use refdiv 1 and postdiv 2, so the frequency is 50 MHz times
fbdiv with a VCO between 200 and 900 MHz. The codes assume 5 mV per step
above 400 mV. The meter limits are 5 % either side of the nominal count for
a meter window of 2000 reference cycles (20 us), which leaves room for the
one-divider-period error of a generated clock divided by 64. A meter window
other than 2000 reference cycles needs new limits in the table.

.. list-table:: COMPUTE (PLL0, PLL1) and NOC (PLL2)
   :header-rows: 1

   * - OPP
     - frequency (MHz)
     - fbdiv
     - vcode
     - voltage (mV)
     - mon_lo
     - mon_hi
   * - 0
     - 100
     - 2
     - 30
     - 550
     - 1900
     - 2100
   * - 1
     - 150
     - 3
     - 35
     - 575
     - 2850
     - 3150
   * - 2
     - 200
     - 4
     - 40
     - 600
     - 3800
     - 4200
   * - 3
     - 250
     - 5
     - 45
     - 625
     - 4750
     - 5250
   * - 4
     - 300
     - 6
     - 50
     - 650
     - 5700
     - 6300
   * - 5
     - 350
     - 7
     - 55
     - 675
     - 6650
     - 7350
   * - 6
     - 400
     - 8
     - 60
     - 700
     - 7600
     - 8400
   * - 7
     - 450
     - 9
     - 65
     - 725
     - 8550
     - 9450

.. list-table:: SOC (PLL3)
   :header-rows: 1

   * - OPP
     - PLL3 (MHz)
     - fbdiv
     - vcode
     - voltage (mV)
     - highest SOC slice clock supported (MHz)
   * - 0
     - 450
     - 9
     - 40
     - 600
     - 200
   * - 1
     - 450
     - 9
     - 45
     - 625
     - 250
   * - 2
     - 450
     - 9
     - 50
     - 650
     - 300
   * - 3
     - 450
     - 9
     - 55
     - 675
     - 350
   * - 4
     - 450
     - 9
     - 60
     - 700
     - 400
   * - 5
     - 450
     - 9
     - 65
     - 725
     - 450
   * - 6
     - 450
     - 9
     - 65
     - 725
     - 450
   * - 7
     - 450
     - 9
     - 65
     - 725
     - 450

Every SOC entry has the limits 8550 and 9450.

PLL3 runs at 450 MHz in every SOC OPP, so a SOC OPP change is a voltage change
only and PLL3 is never relocked. The clocks that cannot tolerate a change of
rate under traffic (HOST_PIPE for the PCIe PIPE, UART, and on the NOC rail
MEMCTL_PHY) therefore keep their frequency. SOC frequency scaling is done by
firmware with the slice dividers. Firmware raises the SOC OPP before it
raises a SOC divider output above what the current OPP supports, and lowers
the dividers before it lowers the OPP. The fixed-rate SOC clocks must not run
above 200 MHz, so every SOC OPP supports them (for example HOST_PIPE at
PLL3 / 3 = 150 MHz).

Effective target
----------------

Each rail keeps OPP_REQ, written by ``cfg_i.opp_we[rail]`` with
``cfg_i.opp_req[rail]`` (reset 0). The effective target is the lower of
OPP_REQ and the thermal cap ``therm_cap_i[rail]`` (7 means no cap). Both are
registered, so the effective target follows a write or a cap change by two
cycles, and a transition starts on the third cycle after the write.

- One transition runs per rail. A transition starts from IDLE when the
  effective target differs from the current OPP, and its destination is
  fixed when it starts.
- Requests and cap changes during a transition are not queued. When the
  transition ends, the controller compares the newest effective target with
  the OPP it reached and starts again if they differ, so intermediate values
  are skipped.
- After an aborted transition the rail waits. It starts again only after a
  new OPP_REQ write to the rail or a change of its cap. A write or cap change
  that arrived while the aborted transition was running counts, so the newest
  target is still taken.

Status
------

.. list-table:: ``stat_o`` per rail
   :header-rows: 1

   * - field
     - meaning
   * - ``rail[r].cur``
     - OPP whose frequency runs on the rail; the voltage is at least that
       entry's code
   * - ``rail[r].target``
     - effective target, min(OPP_REQ, cap)
   * - ``rail[r].busy``
     - a transition (including the boot transition and an abort) is running,
       or one is about to start because the effective target differs from
       ``cur`` and the rail is not waiting after an error
   * - ``rail[r].active_pll``
     - COMPUTE only: 0 PLL0, 1 PLL1 (equals ``compute_pll_sel_o``); 0 on the
       other rails
   * - ``done_evt[r]``
     - one cycle when a transition ends without an error (DVFS_DONE)
   * - ``err_evt[r]``
     - one cycle when a transition ends with an error (DVFS_ERR)
   * - ``err[r]``
     - causes of the last failed transition, valid with ``err_evt`` and held
       until the next transition ends

``err[r]`` has ``lock_timeout``, ``lock_lost``, ``vreg_timeout`` and
``refused``. More than one of the first three can be set, because an abort
can itself meet a second failure. ``refused`` is set alone when the
transition was refused (see NOC and SOC relock) and nothing was changed.

After reset
-----------

Each rail runs a boot transition to OPP 0 as soon as ``core_rst_n`` is
released. It is an ordinary raise from nothing: the regulator request with
entry 0's code, then entry 0's PLL configuration on PLL0, PLL2 and PLL3,
enable and lock. PLL1 stays disabled as the spare and ``compute_pll_sel_o``
stays 0. Every slice runs on the RO at this point, so nothing is parked or
moved. The boot transition ends with DVFS_DONE, or with DVFS_ERR if the
regulator or the PLL times out. Firmware must wait for ``busy`` to clear on
a rail before it moves slices onto the rail's PLL.

A boot transition that fails leaves the PLL disabled. The rail then counts
as having no running PLL, and the next transition that starts on it (after an
OPP_REQ write, to any OPP including 0) relocks the PLL whatever the table
says.

Raise and lower
---------------

A transition from OPP *a* to OPP *b* with *b* > *a* is a raise, *b* < *a* a
lower. A relock is needed when the PLL configuration of entry *b* differs
from the configuration running on the rail's PLL, or the rail has no running
PLL. Without a relock the transition is only the regulator step.

Raise:

#. Regulator step with entry *b*'s code.
#. PLL step with entry *b*'s configuration, if a relock is needed.
#. DVFS_DONE, ``cur`` = *b*.

Lower:

#. PLL step with entry *b*'s configuration, if a relock is needed.
#. Regulator step with entry *b*'s code.
#. DVFS_DONE, ``cur`` = *b*.

Regulator step
--------------

The regulator port is a four-phase handshake per rail with the code held.

#. The controller waits until the synchronized ``vreg_ack_i`` is low, in case
   the previous handshake has not returned to zero.
#. It drives the new code on ``vreg_code_o`` with ``vreg_req_o`` low.
#. One cycle later it raises ``vreg_req_o``.
#. When the synchronized ack is high the voltage has settled. The controller
   drops ``vreg_req_o`` and the step is done. It does not wait for the ack
   to fall, which overlaps the return to zero with the PLL step.

``vreg_code_o`` changes only while ``vreg_req_o`` and the synchronized ack
are both low. The whole step (steps 1 to 4) has a timeout of
``cfg_i.vreg_timeout_us`` microsecond ticks (reset 200).

PLL step on COMPUTE
-------------------

PLL0 and PLL1 form a ping-pong pair. The active PLL is ``compute_pll_sel_o``,
the other one (the spare) is disabled. COMPUTE slices that select PLL0 or
PLL1 run on the active PLL.

#. The spare's configuration is written on ``pll_cfg_o`` while its
   ``pll_en_o`` is low, and its meter limits are set from the entry.
#. Once the synchronized lock of the spare reads low, ``pll_en_o`` of the
   spare rises (one cycle after the configuration at the earliest).
#. The controller waits for the synchronized lock. The lock timeout of
   ``cfg_i.lock_timeout_us`` microsecond ticks (reset 100) counts from step
   1.
#. Lock must then stay high for 16 cycles. A drop in this window is a lost
   lock.
#. ``compute_pll_sel_o`` flips. clkgen moves every COMPUTE slice that
   selects the pair onto the new PLL through the glitch-free mux, so a
   cluster clock stops for at most the mux gap.
#. The controller waits until no COMPUTE slice reports the old PLL in
   ``slice_stat_i[c].src`` and no COMPUTE slice is busy. This wait has no
   timeout of its own because clkgen leaves a dead source within its own
   timeout.
#. ``pll_en_o`` of the old PLL drops. It is now the spare.

The spare is not used while it is disabled, so its configuration is free to
change at step 1. A write of a COMPUTE slice onto the pair during a
transition is harmless, because it always lands on the active PLL.

PLL step on NOC and SOC
-----------------------

The rail has one PLL, so the slices running on it are parked on the reference
while it relocks.

#. Park: ``park_o[c]`` rises for every slice of the rail that reports the
   rail's PLL as its source or is busy. Until step 6 the controller keeps
   adding slices of the rail that start to report the PLL or become busy.
   SYS is parked like any other SOC slice. It slows to the reference rate
   and never stops beyond the mux gap.
#. The controller waits until every parked slice reports ``parked`` (or
   ``failover``) and is not busy.
#. ``pll_en_o`` drops.
#. The new configuration is written on ``pll_cfg_o`` and the meter limits
   are set from the entry.
#. Once the synchronized lock reads low, ``pll_en_o`` rises. The controller
   waits for lock with the lock timeout counted from step 4, and lock must
   stay high for 16 cycles as on COMPUTE.
#. Return: every ``park_o`` bit drops. The controller waits until every
   slice it had parked reports neither ``parked`` nor busy.

clkgen must hold ``slice_stat_o[c].parked`` until the slice has left the
reference after ``park_i[c]`` drops (or mark it busy before it clears
``parked``), because the controller takes "neither parked nor busy" as the
end of the return.

Firmware must not select the rail's PLL on a slice of that rail while the
rail is busy. Such a write is caught when the slice reports busy and the slice
is parked then, but until that is seen the slice may switch towards a PLL
that is disabled.

NOC and SOC relock rule
-----------------------

DDR and PCIe traffic cannot follow a change of MEMCTL_PHY or HOST_PIPE, and
a UART loses characters. A transition that needs a relock of PLL2 or PLL3 is
therefore refused while one of these clocks runs on the PLL:

- NOC: MEMCTL_PHY reports PLL2 as its source and is not gated.
- SOC: HOST_PIPE or UART reports PLL3 as its source and is not gated.

A refused transition changes nothing: no regulator request, no park, ``cur``
stays, and ``err_evt`` is raised with only ``err.refused`` set. The rail then
waits as after an abort. With the reset SOC table no SOC transition needs a
relock, so the rule never refuses one. An NOC relock is possible while
MEMCTL is powered down or MEMCTL_PHY is gated or runs on another source.
Coordinating a relock with DDR self-refresh is later work.

Aborts
------

Three failures abort a transition: a lock timeout, a lock lost before the
switch (step 4 above), and a regulator timeout. The controller records the
cause, puts the rail back as described below and raises ``err_evt``.

.. list-table::
   :header-rows: 1

   * - failure
     - what the controller does
     - state left
   * - regulator timeout in a raise
     - drops ``vreg_req_o``, no PLL step
     - ``cur`` = old OPP, frequency unchanged, voltage between the old and
       the new code
   * - regulator timeout in a lower
     - drops ``vreg_req_o``; the frequency has already moved
     - ``cur`` = new OPP, voltage between the old and the new code, which
       is at least what the new frequency needs
   * - lock timeout or lock lost on COMPUTE
     - disables the spare; in a raise, a regulator step back to the old code
     - ``cur`` = old OPP on the old active PLL, ``compute_pll_sel_o``
       unchanged, old voltage
   * - lock timeout or lock lost on NOC or SOC
     - disables the PLL, writes the old configuration, relocks with the same
       lock rules and returns the slices; in a raise, a regulator step back
       to the old code
     - ``cur`` = old OPP on the old configuration, old voltage
   * - the relock to the old configuration fails too
     - disables the PLL, slices stay parked on the reference; in a raise,
       the regulator step back
     - ``cur`` = old OPP, clocks on the reference, the rail has no running
       PLL
   * - the regulator step back times out
     - drops ``vreg_req_o``
     - as above with the voltage between the two codes, never below the old
       one

A failure during a boot transition leaves the PLL disabled and is not
followed by a relock or a regulator step back. A lock lost after the switch
is not a DVFS abort; the meter of the PLL reports it through CLK_FAIL.

Meter masking and limits
------------------------

``src_mask_o[SRC_PLL0 + p]`` is 1 while PLL *p* is disabled, and from the
cycle its configuration is written until the switch onto it (the COMPUTE
flip or the NOC and SOC return). ``src_mask_o[SRC_RO]`` and
``src_mask_o[SRC_REF]`` are always 0. The clock monitor masks the meter until
two full windows after the bit drops. Parked and switching slices are masked
by clkgen, not here.

``pll_lo_o[p]`` and ``pll_hi_o[p]`` hold ``mon_lo`` and ``mon_hi`` of the
entry PLL *p* was last configured with (0 until the first configuration).

Timeouts
--------

A timeout counts rising ``us_tick_i`` pulses from the start of its step and
expires on the tick that brings the count to the limit, so it lasts between
limit - 1 and limit microseconds. A limit of 0 expires on the first cycle of
the step. The limits are read from ``cfg_i`` while they count.

PLL port
--------

``pll_cfg_o[p]`` is held while ``pll_en_o[p]`` is 1 and changes only while it
is 0, at least one cycle before the enable rises. ``pll_lock_i[p]`` is
asynchronous and is only looked at during a PLL step. An enabled PLL keeps
its configuration until it is disabled.

Timing
------

.. list-table::
   :header-rows: 1

   * - step
     - sys_clk cycles beyond the model's own time
   * - regulator step
     - about 6 (synchronizer and register stages)
   * - COMPUTE PLL step
     - about 22 plus the lock time and the slice move
   * - OPP_REQ write to the start of the transition
     - 3

A COMPUTE raise with every cluster on the pair therefore ends within the
regulator settle time, the lock time and the 200-cycle budget, as long as
the slice move (two synchronizer stages on each side of the mux, and the
status synchronizer back into sys_clk) takes less than about 150 cycles.

Reset
-----

``core_rst_n`` clears every register of the unit: all four ``pll_en_o`` drop,
``vreg_req_o`` drops, ``park_o`` and ``compute_pll_sel_o`` return to 0. A
core reset asserted during a regulator handshake withdraws the request, and
the regulator must keep its output at the last settled voltage until the next
request. Because a cold reset first returns every slice to its boot setting
on the RO, no slice runs on a PLL when the PLLs are disabled. After the
release the boot transition runs as described above. A warm reset does not
reach shp_dvfs.

Not built
---------

System OFF entry (``aon_park_i``, ``aon_parked_o``) is not built.
``aon_parked_o`` is held at 0 (nothing parked) and ``aon_park_i`` is ignored.
