Always-on control
=================

shp_aon_ctl runs on ``ref_clk`` (100 MHz) and is reset by ``aon_rst_n``
(POR or brownout). It brings the chip up after power-on, holds the register
window 0x100 to 0x17F, generates the microsecond tick and carries the system
mode FSM. Its outputs to the ring oscillator (``ro_en_o``, ``ro_trim_o``,
``ro_div_o``) change only at the boot steps below or on a write to RO_TRIM or
RO_DIV. ``aon_por_n`` is not used: a brownout reruns the whole boot,
including the OTP read.

Boot sequence
-------------

Cycle counts are ``ref_clk`` cycles unless marked otherwise. Step 1 starts in
the first cycle after ``aon_rst_n`` is released.

#. The ring oscillator runs untrimmed from reset (``ro_en_o`` 1,
   ``ro_trim_o`` 0x80, ``ro_div_o`` 32), so every generated clock runs at
   RO/32. ``boot_release_o`` is 0. The sequence waits for
   ``ro_div_reloaded_i``.
#. OTP word 0 is read. ``otp_req_o`` rises in the cycle after step 1 ends,
   with ``otp_addr_o`` 0, and falls in the cycle after ``otp_ack_i``. If no
   acknowledge has come after 64 cycles of request, the request falls and
   the word takes its defaults.
#. One cycle with ``otp_req_o`` low.
#. OTP word 1 is read the same way, unless word 0 was read without error and
   marks the part blank, in which case the list is empty and no read is
   made.
#. The trim and the boot divider are applied to ``ro_trim_o`` and
   ``ro_div_o`` in one cycle.
#. The sequence waits for the pre-divider to take the new value. It first
   waits up to 16 cycles for ``ro_div_reloaded_i`` to fall, because the
   clock generator reports the change only after its own synchronizers, then
   waits for ``ro_div_reloaded_i`` high.
#. ``boot_release_o`` rises and stays 1 until the next POR or brownout.
   shp_rst then releases ``core_rst_n``.
#. An ALL_ON request (``pd_req_o`` with mask all ones, ``power_off`` 0,
   ``exact`` 1, ``pd_src_o`` REQ_BOOT) crosses into ``sys_clk``. It reaches
   shp_pd_sched once ``core_rst_n`` is released and is held until
   ``pd_rsp_i.done``. ALL_ON is always a valid target.
#. The sequence waits for ``mgmt_released_i``, which shp_rst raises when the
   release chain has let the MGMT CPU out of reset.
#. If the boot power-down list is not empty it is submitted as an ordinary
   request (mask the list, ``power_off`` 1, ``exact`` 0, REQ_BOOT). If the
   scheduler rejects it, shp_pd_sched records PD_ERR with SRC boot,
   OTP_STAT.LIST_REJECTED is set, and the chip runs with every domain on.
#. SYS_STAT.BOOT_DONE is set and the mode FSM is in ACTIVE.

Steps 2 to 5 take 6 cycles when the OTP acknowledges in the cycle after each
request. The new trim and divider reach ``ro_trim_o`` and ``ro_div_o`` in the
first cycle of step 6. Step 6 then takes at most 16 cycles plus the time the
clock generator needs to report the reload, and ``boot_release_o`` rises in
the cycle after ``ro_div_reloaded_i`` is seen high.

The request of step 8 crosses through a four-phase handshake (2 ``sys_clk``
cycles in, 2 ``ref_clk`` cycles back), so ``pd_req_o.valid`` rises 3 to 4
``sys_clk`` cycles after the request is raised on the ``ref_clk`` side, or
after ``core_rst_n`` release if that is later.

Cold reset
~~~~~~~~~~

A cold reset other than POR or brownout (``cold_rst_i`` high) does not reset
shp_aon_ctl. The sequence returns to step 8 once ``cold_rst_i`` has fallen
and any boot request still in the crossing has been answered. The OTP is not
read again and ``boot_release_o`` stays 1, so RO_TRIM and RO_DIV keep
whatever value they had before the reset. A request in the crossing when the
core reset asserts is presented again to the scheduler after the release,
because the scheduler side of the handshake is reset with ``core_rst_n``.

OTP words
---------

========= ============ =========================================================
word      bits         use
========= ============ =========================================================
0 CLOCK   [7:0]        RO trim code
0 CLOCK   [14:8]       boot divider, valid 1 to 64
0 CLOCK   [31]         programmed flag, 0 means a blank part
1 PDLIST  [23:0]       boot power-down list, 1 is a domain powered down
========= ============ =========================================================

Defaults and their record in OTP_STAT:

============================== ============================================ ===================
case                           values used                                  OTP_STAT
============================== ============================================ ===================
word 0 read error              trim 0x80, divider 4                         CLOCK_ERR
word 0 timeout (64 cycles)     trim 0x80, divider 4                         CLOCK_TIMEOUT
word 0 bit 31 clear            trim 0x80, divider 4, empty list, no read    BLANK
boot divider 0 or above 64     OTP trim, divider 4                          DIV_INVALID
word 1 read error              empty list                                   LIST_ERR
word 1 timeout (64 cycles)     empty list                                   LIST_TIMEOUT
============================== ============================================ ===================

OTP_STAT.DONE is set when the values have been applied (step 5).
OTP_PDLIST reads the list in use, 0 when a default was taken. Reserved bits
of both words are ignored. An acknowledge that arrives while no request is
open is ignored.

Microsecond tick
----------------

A counter on ``ref_clk`` pulses ``us_tick_ref_o`` for one cycle every 100
cycles, the first time in the 100th cycle after reset release.
``us_tick_sys_o`` is the same pulse carried into ``sys_clk`` by a pulse
synchronizer, 2 to 3 ``sys_clk`` cycles later. A tick that finds the
synchronizer still busy is dropped rather than queued. This only happens
while ``core_rst_n`` holds the ``sys_clk`` side in reset, so no tick is lost
after boot as long as ``sys_clk`` runs above about 3 MHz.

AON_TIMER loads on a write and counts down by one on each ``us_tick_ref_o``
until it reaches 0.

Register window
---------------

The window registers are listed with the rest of the map. Each access from
shp_regs is answered in the ``ref_clk`` cycle in which it arrives from the
crossing. shp_aon_ctl answers with an error for an unmapped offset, a
write to a read-only register, RST_REQ = 3 and RO_DIV outside 1 to 64, and
in those cases changes nothing. shp_regs has already refused strobes, locked
groups and read-only targets before the crossing.

============== ==============================================================
register       effect of a write
============== ==============================================================
RST_REQ        1 or 2 requests a cold or warm reset from shp_rst
               (``sw_rst_req_o``, one-cycle ``sw_rst_req_valid_o``)
RST_CFG        drives ``rst_wdog_cold_o`` and ``rst_dbg_cold_o``
RST_STAGE      drives ``rst_stage_cycles_o``
SYS_MODE       starts a mode change (next section)
RO_TRIM        drives ``ro_trim_o`` from the next cycle
RO_DIV         drives ``ro_div_o`` from the next cycle
============== ==============================================================

The reset request of RST_REQ is passed to shp_rst 32 ``ref_clk`` cycles after
the write has been answered. A cold reset asserts ``core_rst_n``, and
without the delay it could cut off the APB transfer that asked for it. The
delay covers the return of the acknowledge for ``sys_clk`` down to about
15 MHz.

System mode
-----------

The mode FSM keeps the mode in effect (SYS_STAT.MODE) and the last mode
requested (SYS_MODE, also SYS_STAT.REQUESTED). Only ACTIVE is built in this
release:

- A SYS_MODE write of ACTIVE is entered at once and NOT_ENTERED is cleared.
- A SYS_MODE write of IDLE, SLEEP or OFF is stored and reads back, but the
  mode is not entered. SYS_STAT.MODE stays ACTIVE and SYS_STAT.NOT_ENTERED
  is set.
- Every SYS_MODE write raises the SYS_MODE event (``irq_evt_o``, IRQ_STATUS
  bit 9) once SYS_STAT shows its outcome.
- A warm reset (``warm_rst_i``) returns the FSM and the SYS_MODE register to
  ACTIVE and clears NOT_ENTERED.

Not built
~~~~~~~~~

- IDLE, SLEEP and OFF entry and exit, with ``idle_req_o``, ``pll_park_o``
  and mode requests through ``pd_req_o`` (REQ_MODE). ``idle_req_o`` and
  ``pll_park_o`` are held at 0.
- Wake sources (``wake_pin_i``, ``host_wake_i``, AON timer expiry,
  ``lpi_wake_i``). WAKE_EN, IDLE_MASK and SLEEP_MASK only hold their values.
- Exit from a hot shutdown (``hot_shutdown_i``, ``hot_shutdown_done_i``)
  through a wake event and a cold boot.
