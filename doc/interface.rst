=======================================
Shepparton PRCM interface specification
=======================================

The PRCM owns every power switch, isolation and retention control, generated
clock and functional reset of the inference SoC. Firmware programs it over a
32-bit APB4 slave. Each change of power, clock or voltage state is a handshake
between two units, never a write that takes effect at once. This document
states what is seen at the ports and registers of ``shp_prcm_top`` and the
rules between units, fully enough to write the reference model and the tests
from it.

Clock and reset domains
=======================

.. list-table::
   :header-rows: 1

   * - Clock
     - Frequency
     - Logic on it
   * - ``ref_clk_i``
     - 100 MHz
     - always-on control, reset sources and cause log, meter windows, the
       microsecond tick
   * - ``sys_clk_i``
     - generated clock SYS returned through the chip clock tree, 450 MHz at
       most, RO/32 at boot
     - registers, scheduler, domain controllers, Q-Channels, DVFS, thermal,
       per-domain reset control; APB PCLK
   * - ``ro_clk_i``
     - ring oscillator, 1 GHz trimmed, at most 1.5 GHz untrimmed
     - the RO pre-divider only
   * - ``pll_clk_i[3:0]``
     - at most 450 MHz
     - mux synchronizers, meter counters
   * - ``gen_clk_o[39:0]``
     - per source and divider
     - dividers, gates, reset synchronizers of that clock

sys_clk is never stopped. The testbench, like the chip, connects
``gen_clk_o[0]`` to ``sys_clk_i``.

.. list-table:: Internal resets
   :header-rows: 1

   * - Reset
     - Asserted by
     - Holds
   * - ``aon_por_n``
     - POR only
     - the reset cause log, OTP-loaded values
   * - ``aon_rst_n``
     - POR or brownout
     - always-on control, reset source logic, clock datapath (muxes,
       dividers, meters)
   * - ``core_rst_n``
     - POR, brownout or any cold reset
     - everything on sys_clk

A warm reset asserts none of the three. The effect of each reset on its own
is given in the sections of the units below.

Ports of shp_prcm_top
=====================

Widths use the counts of ``shp_pkg``: 24 domains, 40 generated clocks, 32
resets, 4 PLLs, 3 rails, 8 sensors, 8 clusters. A port marked async is
synchronized inside the PRCM. Reset values are those seen while
``por_ni`` is low.

.. list-table:: Clocks, reset sources, wake and interrupt
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Reset value
     - Meaning
   * - ``ref_clk_i``
     - in
     - 1
     - 
     - 
     - 100 MHz reference
   * - ``sys_clk_i``
     - in
     - 1
     - 
     - 
     - system clock, the returned SYS generated clock
   * - ``ro_clk_i``
     - in
     - 1
     - 
     - 
     - ring oscillator output
   * - ``pll_clk_i``
     - in
     - 4
     - 
     - 
     - PLL0 to PLL3 outputs
   * - ``por_ni``
     - in
     - 1
     - async
     - 
     - power-on reset, active low
   * - ``brownout_i``
     - in
     - 1
     - async
     - 
     - brownout detector, active high
   * - ``wdog_rst_req_i``
     - in
     - 1
     - async
     - 
     - watchdog reset request, a pulse of any width or a rising level
   * - ``dbg_rst_req_i``
     - in
     - 1
     - async
     - 
     - debugger reset request, a pulse of any width or a rising level
   * - ``wake_pin_i``
     - in
     - 1
     - async
     - 
     - wake pin; a rising edge is a wake event, with low and high
       phases of at least two ref_clk cycles each
   * - ``host_wake_i``
     - in
     - 1
     - async
     - 
     - host wake request; a rising edge is a wake event, with low and high
       phases of at least two ref_clk cycles each
   * - ``irq_o``
     - out
     - 1
     - sys_clk
     - 0
     - level interrupt, OR of the enabled IRQ_STATUS bits

.. list-table:: APB4 slave (PCLK is sys_clk, PRESETn is core_rst_n)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Reset value
     - Meaning
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - sys_clk
     - 
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - sys_clk
     - 
     - byte address; an address with bits 1:0 not zero is refused (see
       `Errors`_)
   * - ``pwdata_i``
     - in
     - 32
     - sys_clk
     - 
     - write data
   * - ``pstrb_i``
     - in
     - 4
     - sys_clk
     - 
     - write strobes; a write needs all four set
   * - ``pprot_i``
     - in
     - 3
     - sys_clk
     - 
     - accepted and ignored
   * - ``pready_o``
     - out
     - 1
     - sys_clk
     - 0
     - held low while core_rst_n is asserted
   * - ``prdata_o``
     - out
     - 32
     - sys_clk
     - 0
     - read data
   * - ``pslverr_o``
     - out
     - 1
     - sys_clk
     - 0
     - error, only with ``pready_o``

.. list-table:: Power switches, isolation and retention (one bit per domain)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Reset value
     - Meaning
   * - ``sw_trickle_en_o``
     - out
     - 24
     - sys_clk
     - 0
     - trickle switch chain enable
   * - ``sw_trickle_ack_i``
     - in
     - 24
     - async
     - 
     - trickle chain ack, follows the enable both ways
   * - ``sw_main_en_o``
     - out
     - 24
     - sys_clk
     - 0
     - main switch chain enable
   * - ``sw_main_ack_i``
     - in
     - 24
     - async
     - 
     - main chain ack, follows the enable both ways
   * - ``iso_en_o``
     - out
     - 24
     - sys_clk
     - all 1
     - isolation clamp enable on the domain outputs
   * - ``ret_save_o``
     - out
     - 24
     - sys_clk
     - 0
     - retention save pulse
   * - ``ret_restore_o``
     - out
     - 24
     - sys_clk
     - 0
     - retention restore pulse
   * - ``sram_pm_o``
     - out
     - 24 x 2
     - sys_clk
     - OFF (2)
     - SRAM macro power mode: 0 normal, 1 retention, 2 off

.. list-table:: Low-power interfaces
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Reset value
     - Meaning
   * - ``qreqn_o``
     - out
     - 24
     - sys_clk
     - 0
     - Q-Channel QREQn per domain
   * - ``qacceptn_i``, ``qdeny_i``, ``qactive_i``
     - in
     - 24 each
     - async (device clock)
     - 
     - Q-Channel device responses
   * - ``preq_o``
     - out
     - 8
     - sys_clk
     - 0
     - P-Channel PREQ per cluster
   * - ``pstate_o``
     - out
     - 8 x 4
     - sys_clk
     - PST_OFF (0)
     - P-Channel PSTATE per cluster, encoded as in the P-Channel section
   * - ``paccept_i``, ``pdeny_i``
     - in
     - 8 each
     - async (cluster clock)
     - 
     - P-Channel responses
   * - ``pactive_i``
     - in
     - 8 x 4
     - async (cluster clock)
     - 
     - P-Channel PACTIVE per cluster, bits as in the P-Channel section

.. list-table:: Generated clocks and resets
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Reset value
     - Meaning
   * - ``gen_clk_o``
     - out
     - 40
     - own
     - RO/32, domain clocks gated
     - generated clocks in the order of the clock table
   * - ``rst_no``
     - out
     - 32
     - own generated clock
     - all 0
     - functional resets, asynchronous assert, release synchronous to the
       reset's clock

.. list-table:: PLLs, regulators, sensors, OTP and RO
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Reset value
     - Meaning
   * - ``pll_en_o``
     - out
     - 4
     - sys_clk
     - 0
     - PLL enable
   * - ``pll_cfg_o``
     - out
     - 4 x 21
     - sys_clk
     - 0
     - {refdiv[5:0], fbdiv[11:0], postdiv[2:0]}; changed only while the PLL
       is disabled
   * - ``pll_lock_i``
     - in
     - 4
     - async
     - 
     - PLL lock
   * - ``vreg_code_o``
     - out
     - 3 x 8
     - sys_clk
     - 0
     - regulator voltage code per rail, held while ``vreg_req_o`` is high
   * - ``vreg_req_o``
     - out
     - 3
     - sys_clk
     - 0
     - four-phase request per rail
   * - ``vreg_ack_i``
     - in
     - 3
     - async
     - 
     - four-phase acknowledge per rail, high once the voltage has settled
   * - ``cpm_req_o``
     - out
     - 10
     - sys_clk
     - 0
     - four-phase request per critical-path monitor (AVS)
   * - ``cpm_ack_i``
     - in
     - 10
     - async
     - 
     - four-phase acknowledge per monitor, code valid while high
   * - ``cpm_code_i``
     - in
     - 10 x 8
     - monitor
     - 
     - margin code, held while ``cpm_ack_i`` is high
   * - ``droop_i``
     - in
     - 8
     - async
     - 
     - droop detector output per cluster, isolation clamp 0
   * - ``droop_en_o``
     - out
     - 8
     - sys_clk
     - 0
     - droop detector enable per cluster
   * - ``droop_thresh_o``
     - out
     - 8 x 8
     - sys_clk
     - 0
     - droop threshold code per cluster
   * - ``act_req_o``
     - out
     - 8
     - sys_clk
     - 0
     - four-phase activity request per cluster (power capping)
   * - ``act_ack_i``
     - in
     - 8
     - async
     - 
     - activity answer per cluster, held high until the request falls,
       isolation clamp 0
   * - ``act_cnt_i``
     - in
     - 8 x 24
     - CLn_CORE
     - 
     - activity units in the closed window, held while ``act_ack_i`` is
       high
   * - ``tsens_code_i``
     - in
     - 8 x 12
     - sys_clk
     - 
     - temperature code per sensor
   * - ``tsens_valid_i``
     - in
     - 8
     - sys_clk
     - 
     - one-cycle strobe with a new code
   * - ``otp_req_o``
     - out
     - 1
     - ref_clk
     - 0
     - OTP read request, held until the ack
   * - ``otp_addr_o``
     - out
     - 4
     - ref_clk
     - 0
     - OTP word address
   * - ``otp_ack_i``
     - in
     - 1
     - ref_clk
     - 
     - one-cycle ack with ``otp_rdata_i`` and ``otp_err_i``
   * - ``otp_rdata_i``
     - in
     - 32
     - ref_clk
     - 
     - OTP word
   * - ``otp_err_i``
     - in
     - 1
     - ref_clk
     - 
     - read error with the ack
   * - ``ro_en_o``
     - out
     - 1
     - ref_clk
     - 1
     - ring oscillator enable
   * - ``ro_trim_o``
     - out
     - 8
     - ref_clk
     - 0x80
     - ring oscillator trim code; 0x80 is the untrimmed code

Tables
======

Domain ``d`` of index 0 to 23 is CL0..CL7, CL0_MEM..CL7_MEM, NOC, MEMCTL, L2,
HOST, MGMT, BOOTROM, DMA, PERIPH. Reset ``r`` below 24 belongs to domain ``r``,
and resets 24 to 31 are the cluster cores of CL0 to CL7. Every domain has
retention (``HasRetention`` 1), and only CL0 to CL7 have a P-Channel. The level
orders the domains' arrival at the scheduler.

.. list-table:: Domains
   :header-rows: 1

   * - Index
     - Domain
     - Parents
     - Level
     - P-Channel
   * - 0 to 7
     - CL0 to CL7
     - CLn_MEM, NOC, MEMCTL
     - 2
     - yes
   * - 8 to 15
     - CL0_MEM to CL7_MEM
     - NOC
     - 1
     - no
   * - 16
     - NOC
     - none
     - 0
     - no
   * - 17 to 23
     - MEMCTL, L2, HOST, MGMT, BOOTROM, DMA, PERIPH
     - NOC
     - 1
     - no

.. list-table:: Clock slices
   :header-rows: 1

   * - Index
     - Clocks
     - Domain
     - Rail
   * - 0
     - SYS
     - none
     - SOC
   * - 1 to 8
     - CL0_CORE to CL7_CORE
     - CL0 to CL7
     - COMPUTE
   * - 9 to 16
     - CL0_MEM to CL7_MEM
     - CL0_MEM to CL7_MEM
     - COMPUTE
   * - 17, 18
     - NOC, NOC_CFG
     - NOC
     - NOC
   * - 19, 20, 21
     - MEMCTL, MEMCTL_PHY, MEMCTL_CFG
     - MEMCTL
     - NOC
   * - 22
     - L2
     - L2
     - NOC
   * - 23, 24
     - DMA, DMA_CFG
     - DMA
     - NOC
   * - 25, 26, 27
     - HOST, HOST_AUX, HOST_PIPE
     - HOST
     - SOC
   * - 28 to 31
     - MGMT_CPU, MGMT_BUS, DBG, TRACE
     - MGMT
     - SOC
   * - 32
     - BOOTROM
     - BOOTROM
     - SOC
   * - 33 to 38
     - PERIPH, UART, I2C, QSPI, TIMER, GPIO
     - PERIPH
     - SOC
   * - 39
     - OBS
     - none
     - SOC

Enumerations shared through ``shp_pkg`` whose values are register field codes
(``PD_OFF``, ``MODE_ACTIVE``, ``SRC_RO`` and the like) keep upper-case names,
while the states of a machine local to one module are CamelCase with a prefix
of their own (``ModeActive``, ``QRun``, ``DvfsIdle``).

.. list-table:: Valid power states (1 on, 0 off, X either)
   :header-rows: 1

   * - Row
     - NOC
     - HOST
     - MGMT
     - MEMCTL
     - BOOTROM, L2, DMA, PERIPH
     - CLn_MEM
     - CLn
   * - ALL_ON
     - 1
     - 1
     - 1
     - 1
     - 1
     - 1
     - 1
   * - CLUSTERS_PARTIAL
     - 1
     - 1
     - 1
     - X
     - X
     - X
     - X
   * - MGMT_OFF
     - 1
     - 1
     - 0
     - X
     - X
     - X
     - 0
   * - MEMCTL_OFF
     - 1
     - 1
     - X
     - 0
     - X
     - X
     - 0
   * - SYSTEM_OFF
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0

A target is valid when every parent of an on domain is on and the target
matches at least one row. SYSTEM_OFF is reached only through SYS_MODE or a hot
shutdown, never through PD_REQ.

Requests that meet
==================

Each unit section states the outcome where two requests meet on its own
state. The rules that span units are collected here.

.. list-table::
   :header-rows: 1

   * - Where
     - Requests
     - Outcome
   * - target vector
     - firmware PD_REQ, boot or system mode, hot shutdown in one cycle
     - one source is taken per cycle, hot shutdown first, then round-robin;
       each request is checked against the target left by the one before
   * - one domain
     - a new target while a sequence runs
     - the cancel rules of the power section: nearest safe state, never
       mid-sequence
   * - one slice
     - failover, DVFS park and CLK_CFG
     - failover wins over park, park over CLK_CFG; a CLK_CFG write during a
       switch becomes the next target and is applied when the switch ends
   * - one slice
     - CLK_CFG selecting the rail's PLL while that rail's DVFS transition
       runs
     - not allowed: firmware waits for OPP_STAT busy to clear first
   * - one rail
     - OPP_REQ and a thermal cap change during a transition
     - the transition in flight ends first; then the lower of the newest
       OPP_REQ and the cap is taken
   * - target vector
     - SYS_MODE write of IDLE, SLEEP or OFF, then PD_REQ_SET or PD_REQ_CLR
       0 or more idle cycles later
     - the power request is refused (PD_ERR.STATE, SRC firmware) from the
       acceptance of the SYS_MODE write until the mode FSM is back in
       ACTIVE; a refused SYS_MODE write, or ACTIVE written in ACTIVE,
       refuses nothing
   * - target vector
     - PD_REQ_SET or PD_REQ_CLR from the rise of the hot shutdown until the
       cold reset that ends the hot path
     - refused (PD_ERR.STATE, SRC firmware, DOMAIN 31), no target changes
       and no domain moves; the hot shutdown flag of shp_therm holds until
       the core reset, and the mode FSM stays busy through the hot path. A
       request picked before the hot request is applied follows the first
       row
   * - one COMPUTE slice
     - thermal throttle, droop stretching and the cluster's cap level
     - the deepest of the three levels runs; the droop release ends at the
       cap level; a stop takes priority over all three
   * - W1C flags
     - an event and a firmware clear of the same bit in one cycle
     - the event wins and the bit stays set
   * - resets
     - cold and warm requests together
     - the cold reset runs; the cause follows the fixed priority of the
       reset section
   * - APB
     - any two accesses
     - served one at a time in arrival order; an access is held with
       PREADY low until the previous one, including a PD_REQ check or an
       always-on window crossing, has completed

Reset of each clock domain alone
================================

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect
   * - POR (``por_ni``)
     - everything, including the reset cause log and the OTP values; the
       boot sequence runs from the start
   * - brownout
     - always-on control, reset sources, clock datapath and, through the
       core hold, the whole sys_clk domain; the cause log survives
   * - cold reset (``core_rst_n``)
     - registers, scheduler, domain controllers (every domain back to OFF),
       Q-Channels, DVFS, thermal, AVS, droop and power capping (every cap
       level 0, ``act_req_o`` low); clocks return to the boot setting
       through the glitch-free path before the core reset asserts; the
       always-on unit reruns the boot from the core release
   * - warm reset
     - only the warm-class functional resets, after their Q-Channels are
       quiesced; power states, retention, clocks, PLLs, rails, cap levels
       and every register stay as they were; the system mode returns to
       ACTIVE; a cluster is not sampled for power capping while its core
       reset is asserted
   * - one functional reset ``rst_no[r]``
     - nothing inside the PRCM; a CLn_CORE reset restarts the cluster's
       activity window, so its next activity answer is not judged

No APB transfer completes while ``core_rst_n`` is asserted, and the first
access after its release is served normally.

Registers
=========

Firmware reaches the PRCM through one APB4 slave on ``sys_clk`` (PCLK is
``sys_clk``). Every register is 32 bits wide and word aligned. The block
decodes a 4 KiB space (``PADDR[11:0]``). Bits not listed in a register read 0
and are ignored on write.

Register block
--------------

The register file sits in shp_regs on ``sys_clk``, reset by ``core_rst_n``,
so every register outside the always-on window returns to its reset value on
any cold reset. The always-on window (0x100 to 0x17F) sits in shp_aon_ctl on
``ref_clk``, reset by ``aon_rst_n``, so it survives every cold reset except POR
and brownout.

APB behaviour
-------------

Transfers
~~~~~~~~~

The slave captures the address, write data and strobes in the first cycle of
the access phase. It decodes in that cycle, reads or writes in the second and
drives the registered read data in the third. PREADY is high in the fourth
access cycle, so an ordinary access has exactly three wait states. PPROT is
ignored.

============================= ===============================================
access                        PREADY
============================= ===============================================
register file, read or write  fourth access cycle (3 wait states)
PD_REQ_SET, PD_REQ_CLR        two cycles after the scheduler answers
always-on window              two cycles after the window crossing completes
access refused with PSLVERR   same as a register file access
============================= ===============================================

A write takes effect at the end of the second access cycle. A read returns
the value sampled in the second access cycle. A read that follows a write
therefore sees the new value.

Errors
~~~~~~

PSLVERR is driven together with PREADY. A transfer that ends with PSLVERR
changes no register and produces no side effect (no pulse to a unit, no
request, no window crossing). The cases are:

- an address that is not a register in the map below, read or write,
  including an address with ``PADDR[1:0]`` not zero;
- a write with ``PSTRB`` other than ``4'hF``;
- a write to a register marked RO;
- a write to a register of a locked group that the group's rule refuses
  (see `Lock groups`_);
- a write whose value is refused (the *refused values* column of each
  register), listed together here:

  * CLK_CFG with a DIV outside 1 to 64, or a SRC that the slice's rail does
    not own (a slice may take RO, REF or its own rail's PLL, and COMPUTE
    slices may name PLL0 or PLL1);
  * FAILOVER_DIV outside 1 to 64, or RO_DIV outside 4 to 64 (the whole
    32-bit word compared);
  * RUSH_LIMIT above 4 (the whole 32-bit word compared);
  * OPP_REQ above 7 (the whole 32-bit word compared);
  * MON_WINDOW or MON_LIMIT of a meter whose CLKMON_EN bit is 1;
  * MON_WINDOW whose WINDOW field is above the meter's longest window, 4368
    for meter 0 and 14562 for meters 1 to 12 (see the clock monitor);
  * DROOP_CTRL with STEP below 8, and DROOP_LIMIT whose LIMIT field is 0;
  * PCAP_CTRL with PERIOD, RELEASE_COUNT, HYST or TIMEOUT 0;
  * RST_REQ with the value 3.

A read of an unmapped address returns PRDATA 0 with PSLVERR. A read of a WO
register returns 0 without error. A PD_REQ_SET or PD_REQ_CLR that the
scheduler rejects is not an error on the bus: the write completes normally
and PD_ERR reports the outcome.

Reset
~~~~~

PREADY is low while ``core_rst_n`` is asserted, whatever asserted it (POR,
brownout or a cold reset). A transfer whose access phase begins during reset
waits, and it is decoded and completed after release like any other
transfer. A reset asserted during a transfer abandons it, in any cycle from
the setup phase to the cycle of PREADY. The transfer starts again from the
first step after release, so a master that keeps PSEL and PENABLE high
across the reset sees its access completed once after the release, with
PSLVERR only where the access itself is refused. A transfer that completed
before the reset is not repeated.

For an access to the always-on window this means:

- POR and brownout reset the window together with ``core_rst_n``. A write
  cut by either leaves the window at its reset values, and the write is
  performed after the release. A read cut by either returns the value after
  the release (RST_CAUSE reads the new cause).
- A cold reset does not reset the window. The always-on side may already
  have taken a write cut by a cold reset, and it is then performed a second
  time after the release. Firmware must not count on such a write taking
  effect exactly once. This matters for RST_REQ, the W1C bits of WAKE_EN and
  SYS_MODE. A master of the chip is itself reset by a cold reset, so only a
  master outside the cold-reset group can hold a transfer across it.
- At every ``ref_clk`` edge a window register holds either its value before
  the access or the written value, never a mix and never a value taken from
  a request that was being withdrawn. The same holds for the outputs a
  window register drives (``ro_trim_o``).
- ``aon_rst_n`` holds the clock datapath, so SYS has no edge while it is
  asserted, and ``core_rst_n`` stays asserted until the boot releases it
  (at least the first extender of 8 ``ref_clk`` cycles after ``aon_rst_n``
  ends). No window access can therefore reach the always-on side in the
  first ``ref_clk`` cycle after ``aon_rst_n`` ends. An access set up on the
  first ``sys_clk`` edge after it waits with PREADY low and is served after
  the core release.
- A window access set up in the first ``sys_clk`` cycle after ``core_rst_n``
  ends, or held across the release, is served normally. The sys_clk side of
  the crossing starts from idle, and the always-on side has dropped any
  acknowledge of an access cut by the reset before the release, because the
  cold sequence holds the core for at least 16 ``ref_clk`` cycles.

Power requests
~~~~~~~~~~~~~~

A write to PD_REQ_SET or PD_REQ_CLR presents the request to shp_pd_sched
(``pd_cfg_o.req``, valid held) and PREADY stays low until the scheduler
answers (``pd_stat_i.rsp.done``). PD_REQ_SET sends the mask with
``power_off`` 1, PD_REQ_CLR with ``power_off`` 0. Both send ``exact`` 0. A
read that follows sees PD_TARGET and PD_ERR with the outcome.

Always-on window
~~~~~~~~~~~~~~~~

An access to 0x100 to 0x17F that passes the checks in shp_regs (mapped
address, strobes, RO, lock) is forwarded to shp_aon_ctl. shp_regs raises
``aon_valid_o`` with ``aon_req_o`` (write, address, data) and holds both until
``aon_done_i``. shp_aon_ctl checks the value (RST_REQ, RO_DIV) and answers
with ``aon_rsp_i`` (read data, error). The crossing is a four-phase
handshake with two-flop synchronizers in each direction, and its latency is:

- request to the always-on side: 1 ``sys_clk`` cycle plus 2 to 3 ``ref_clk``
  cycles;
- register access and acknowledge: 2 ``ref_clk`` cycles;
- acknowledge back: 2 to 3 ``sys_clk`` cycles.

With ``sys_clk`` at 450 MHz an access completes in about 60 ns. A second
window access cannot start its crossing until the acknowledge of the first
has returned low, which adds another 3 ``ref_clk`` and 3 ``sys_clk`` cycles
when two window accesses follow each other directly.

Lock groups
-----------

LOCK holds one bit per group. A bit is set by writing 1 and stays set until
the next cold reset (any reset of ``core_rst_n``). While a bit is set, a
write to a register of the group ends with PSLVERR and changes nothing,
except for the control register writes that the group's rule below takes.
Reads are never locked.

===== ====== ========================================================
bit   group  registers
===== ====== ========================================================
0     CLK    CLK_CFG, FAILOVER_DIV, CLKMON_EN, MON_WINDOW, MON_LIMIT,
             RO_TRIM, RO_DIV
1     DVFS   OPP table (VCODE, PLL, LIMIT), PLL_LOCK_TIMEOUT,
             VREG_TIMEOUT
2     THERM  THERM_TRIP, THERM_MAP, THERM_CAP, THERM_CFG, THERM_RANGE,
             THERM_STALE
3     RST    RST_CFG, RST_STAGE_CYCLES
4     AVS    AVS_CTRL (partly), AVS_WIN, AVS_LIMIT, CPM_MASK,
             CPM_TIMEOUT
5     DROOP  DROOP_CTRL (partly), DROOP_LIMIT, DROOP_MARGIN
6     PCAP   PCAP_CTRL, PCAP_ENERGY, PCAP_BUDGET
===== ====== ========================================================

The AVS lock refuses every write of AVS_WIN, AVS_LIMIT, CPM_MASK and
CPM_TIMEOUT. It takes an AVS_CTRL write only when the written PERIOD,
DOWN_COUNT and STEP_UP equal the register's and the write does not set EN
from 0 to 1. Every other AVS_CTRL write ends with PSLVERR and changes
nothing. Firmware can therefore still stop a loop by clearing EN, and it can
restart a loop that a regulator timeout stopped by writing the current value
back with EN set. Such a write is accepted like any other and pulses
``avs_cfg_o.ctrl_we``. AVS_ERR is outside the group and stays writable.

The droop lock follows the same pattern. It refuses every write of
DROOP_LIMIT and DROOP_MARGIN. It takes a DROOP_CTRL write only when the
written HOLD and STEP equal the register's and no EN bit that is 0 in the
register is written 1. Such a write may clear any EN bits and may change
EVT_IE. Every other DROOP_CTRL write ends with PSLVERR and changes nothing.
DROOP_CNT and DROOP_ERR are outside the group, so under the lock firmware
can still give a cluster its rate back from a stuck detector, clear the
error and clear the counts.

The power-capping lock refuses every write of PCAP_CTRL, PCAP_ENERGY and
PCAP_BUDGET, the clearing of an EN bit included. PCAP_STAT and PCAP_EST are
RO, and PCAP_ERR is outside the group and stays writable.

A write ends with PSLVERR when any check refuses it, so a value check and a
lock give the same outcome and neither takes precedence. A locked AVS_CTRL
write that keeps the three fields cannot fail a value check, because the
register never holds a zero field, and neither can a locked DROOP_CTRL write
that keeps STEP.

The lock of RO_TRIM, RO_DIV, RST_CFG and RST_STAGE_CYCLES is checked in
shp_regs before the window crossing, because the lock bits live on
``sys_clk``. A cold reset clears LOCK but not these four registers.

Events and interrupts
---------------------

Flag registers marked W1C are set by a unit event and cleared by writing 1 to
the bit. When a set and a clear meet in the same cycle the set wins, so no
event is lost. Each event also sets its bit in IRQ_STATUS. The interrupt
``irq_o`` is a level, the OR of IRQ_STATUS masked by IRQ_ENABLE. Inputs,
flags and the OR are each registered, so ``irq_o`` rises in the third
``sys_clk`` cycle after a unit's event pulse and falls in the second cycle
after the write that clears the last enabled cause.

===== ============ ===============================================================
bit   cause        set by
===== ============ ===============================================================
0     PD_DONE      any domain controller finishing a power-up or power-down
1     PD_ERR       a scheduler error event, a quiesce deny, a switch-ack timeout or a
                   release chain timeout
2     LPI_ERR      an LPI handshake timeout
3     CLK_FAIL     a clock meter failure
4     DVFS_DONE    a rail finishing an OPP transition
5     DVFS_ERR     a rail aborting or refusing an OPP transition, or a failure in its
                   system OFF entry or exit
6     THERM_WARN   a sensor entering warn
7     THERM_CRIT   a sensor entering crit
8     THERM_FAULT  a sensor fault (range or stale)
9     SYS_MODE     shp_aon_ctl ending a mode transition (see the always-on notes)
10    AVS          any AVS_ERR bit set
11    DROOP        any DROOP_ERR bit set, or a droop event counted while
                   DROOP_CTRL.EVT_IE is 1 (``droop_stat_i.irq_evt``)
12    PCAP         any PCAP_ERR bit set (CEILING, TIMEOUT or OVERRUN of any
                   cluster)
===== ============ ===============================================================

Clearing a unit flag (for example a bit of PD_DONE) does not clear
IRQ_STATUS, and the other way round.

Register map
------------

Access types: RW read and write, RO read only (a write is an error), WO write
only (reads 0), W1C write 1 to clear, W1S write 1 to set. Arrays are listed
once with the address of element 0 and the stride.

Global
~~~~~~

====== ============ ====== ============= ===== ================================
offset name         access reset         lock  fields
====== ============ ====== ============= ===== ================================
0x000  ID           RO     0x53480100    -     [31:0] block identifier
0x004  LOCK         W1S    0x0           -     [0] CLK, [1] DVFS, [2] THERM,
                                                 [3] RST, [4] AVS, [5] DROOP,
                                                 [6] PCAP
0x008  IRQ_STATUS   W1C    0x0           -     [12:0] causes (table above)
0x00C  IRQ_ENABLE   RW     0x0           -     [12:0] enables
====== ============ ====== ============= ===== ================================

Power
~~~~~

====== ============== ====== ========= =====================================================
offset name           access reset     fields
====== ============== ====== ========= =====================================================
0x040  PD_REQ_SET     WO     -         [23:0] domains to power down
0x044  PD_REQ_CLR     WO     -         [23:0] domains to power up
0x048  PD_TARGET      RO     0x0       [23:0] accepted target, 1 is on (scheduler)
0x04C  PD_ERR         mixed  0x0       [0] DEP W1C, [1] STATE W1C, [2] DENY W1C,
                                       [3] TIMEOUT W1C, [4] CHAIN W1C, [5] TRIM W1C,
                                       [9:8] SRC RO, [20:16] DOMAIN RO
0x050  PD_DONE        W1C    0x0       [23:0] domain finished a power-up or power-down
0x054  PD_FAULT       RO     0x0       [23:0] domain is in FAULT
0x058  RUSH_LIMIT     RW     0x4       [2:0] domains ramping at once, 0 to 4 (above 4 refused)
0x05C  PWRGOOD_CNT    RW     0x40      [15:0] power-good count, ``sys_clk`` cycles
0x060  SW_TIMEOUT     RW     0x32      [15:0] switch-ack timeout, microseconds
0x064  DENY_BACKOFF   RW     0x100     [15:0] wait before retrying a denied quiesce, ``sys_clk`` cycles
0x068  LPI_TIMEOUT    RW     0x14      [15:0] LPI handshake timeout, microseconds
0x06C  LPI_ERR        W1C    0x0       [23:0] LPI handshake timed out
0x070  LPI_FORCED     W1C    0x0       [23:0] LPI handshake forced after timeout
0x074  RET_EN         RW     0x0       [23:0] save to retention on power-down
0x078  SRAM_OFF       RW     0x0       [23:0] SRAM pins to off instead of retention
0x080  PD_STAT[d]     RO     0x0       [3:0] STATE (pd_state_e), [8] TARGET;
                                       d = 0..23, stride 4 (0x080..0x0DC)
====== ============== ====== ========= =====================================================

PD_ERR keeps the last event, and every event writes both DOMAIN and SRC.
There are three kinds:

- A scheduler event (DEP, STATE, TRIM, and any DENY or TIMEOUT the
  scheduler reports) brings its own domain and source. TRIM is a power-up
  that a trim fault ended in FAULT. Its DOMAIN is that domain and its SRC
  the source of the accepted request that last changed its target bit.
- A quiesce deny or a switch-ack timeout of a domain controller sets DENY or
  TIMEOUT. DOMAIN is that domain and SRC is the source of the accepted
  request that last changed its target bit (``pd_dom_src_i`` of the
  scheduler).
- A release chain timeout of shp_rst (``chain_err_evt_i``) sets CHAIN.
  DOMAIN is the domain the chain stopped waiting for
  (``chain_err_dom_i``) and SRC is that domain's ``pd_dom_src_i``.

Every flag of the events in one cycle is set. DOMAIN and SRC come from one
of them, in this priority: the scheduler event, then the domain controller
event of the lowest domain index, then the chain. SRC uses req_src_e
(0 firmware, 1 boot, 2 system mode, 3 hot shutdown). A rejected PD_REQ_SET
or PD_REQ_CLR shows as DEP or STATE with SRC 0. The inputs are registered
together, so the source read for a domain is the one presented in the cycle
of its event.

Power registers have no lock group.

Always-on window
~~~~~~~~~~~~~~~~

These live in shp_aon_ctl and reset with ``aon_rst_n``. Fields that only
hold a value in this release are described in the always-on notes.

====== ================= ====== ========= ===== ================================================
offset name              access reset     lock  fields
====== ================= ====== ========= ===== ================================================
0x100  RST_REQ           WO     -         -     [1:0] 1 cold, 2 warm, 0 no action (3 refused)
0x104  RST_CAUSE         RO     -         -     [2:0] rst_cause_e: 0 POR, 1 brownout,
                                                2 watchdog, 3 software, 4 debug, 5 thermal
0x108  RST_CFG           RW     0x0       RST   [0] WDOG_COLD, [1] DBG_COLD
0x10C  RST_STAGE_CYCLES  RW     0x8       RST   [7:0] release extender length,
                                                ``sys_clk`` cycles
0x140  SYS_MODE          RW     0x0       -     [1:0] sys_mode_e: 0 ACTIVE, 1 IDLE, 2 SLEEP,
                                                3 OFF; reads REQUESTED (refused cases in
                                                the system mode notes)
0x144  SYS_STAT          RO     0x0       -     [1:0] MODE in effect, [3:2] REQUESTED,
                                                [4] ENTRY, [5] EXIT, [8] BOOT_DONE, [9] HOT,
                                                [14:12] ABORT: 0 none, 1 wake, 2 deny,
                                                3 refused, 4 warm reset; [20:16]
                                                ABORT_DOMAIN (valid with ABORT deny)
0x148  IDLE_MASK         RW     0x0       -     [23:0] domains quiesced in IDLE
0x14C  SLEEP_MASK        RW     0x0       -     [23:0] domains powered down in SLEEP
0x150  WAKE_EN           mixed  0x1       -     [0] PIN, [1] HOST, [2] TIMER, [3] DEVICE
                                                enables RW; [11:8] WAKE_CAUSE W1C, same
                                                order
0x154  AON_TIMER         RW     0x0       -     [31:0] wake timer, counts down once per
                                                microsecond to 0
0x158  OTP_STAT          RO     0x0       -     [0] DONE, [1] CLOCK_ERR, [2] CLOCK_TIMEOUT,
                                                [3] LIST_ERR, [4] LIST_TIMEOUT, [5] BLANK,
                                                [6] DIV_INVALID, [7] LIST_REJECTED
0x15C  OTP_PDLIST        RO     0x0       -     [23:0] boot power-down list in use
0x160  RO_TRIM           RW     0x80      CLK   [7:0] ring oscillator trim code
0x164  RO_DIV            RW     0x20      CLK   [6:0] RO pre-divider, 4 to 64
====== ================= ====== ========= ===== ================================================

RO_TRIM and RO_DIV show their reset value only until the boot sequence has
applied the OTP values. ABORT and ABORT_DOMAIN keep the last abort until an
accepted SYS_MODE write starts the next entry. A cold reset returns SYS_MODE
and the MODE, REQUESTED, ENTRY, EXIT and HOT fields to 0 but keeps ABORT and
WAKE_CAUSE. RST_CAUSE has no reset value of its own, it reads the
cause log of shp_rst.

Clocks
~~~~~~

====== ================== ====== ============ ===== ==========================================
offset name               access reset        lock  fields
====== ================== ====== ============ ===== ==========================================
0x200  CLK_CFG[c]         RW     0x100        CLK   [2:0] SRC (clk_src_e), [14:8] DIV 1 to 64;
                                                    c = 0..39, stride 4 (0x200..0x29C)
0x2A0  CLK_STAT[c]        RO     -            -     [2:0] SRC, [14:8] DIV, [16] BUSY,
                                                    [17] FAILOVER, [18] PARKED, [19] GATED;
                                                    c = 0..39, stride 4 (0x2A0..0x33C)
0x340  FAILOVER_DIV       RW     0x4          CLK   [6:0] failover divider, 1 to 64
0x344  CLK_FAIL           W1C    0x0          -     [12:0] meter failed, [13] reference lost
0x348  CLKMON_EN          RW     0x0          CLK   [12:0] meter enabled
0x380  MON_WINDOW[m]      RW     0x7D0        CLK   [15:0] window, ``ref_clk`` cycles, at most
                                                    4368 (m = 0) or 14562;
                                                    m = 0..12, stride 16 (0x380..0x440)
0x384  MON_LIMIT[m]       RW     0xFFFF0000   CLK   [15:0] LO, [31:16] HI count limits
0x388  MON_COUNT[m]       RO     -            -     [15:0] last count (0xFFFF saturated),
                                                    [16] FAIL, [17] LOST
====== ================== ====== ============ ===== ==========================================

CLK_CFG holds the last accepted write and reads it back. Its reset value
(SRC RO, DIV 1) is the boot setting of every slice. CLK_STAT reads what the
slice is actually doing. Every accepted CLK_CFG write pulses
``clk_cfg_o.cfg_we`` for one cycle with the slice index, source and divider,
even when the value is unchanged. Writing 1 to a CLK_FAIL bit also pulses
``mon_cfg_o.fail_clr`` for that meter, which releases the sticky failure in
shp_clkmon. Bit 13 is the reference-loss flag of shp_clkmon, and writing 1 to
it pulses ``mon_cfg_o.ref_fail_clr``. MON_COUNT.FAIL and MON_COUNT.LOST are the live state from
shp_clkmon.

Meters 0 to 4 measure RO, PLL0, PLL1, PLL2 and PLL3. Meters 5 to 12 measure
the generated clocks SYS, CL0_CORE, CL7_CORE, NOC, MEMCTL, L2, HOST and
MGMT_CPU.

DVFS
~~~~

====== ================== ====== ============ ===== ==========================================
offset name               access reset        lock  fields
====== ================== ====== ============ ===== ==========================================
0x500  OPP_REQ[r]         RW     0x0          -     [2:0] requested OPP; r = 0..2, stride 4
0x510  OPP_STAT[r]        RO     -            -     [2:0] CUR, [6:4] TARGET, [8] BUSY,
                                                    [9] ACTIVE_PLL (COMPUTE only); stride 4
0x520  DVFS_ERR           W1C    0x0          -     per rail r at bit 4r: [4r] LOCK_TIMEOUT,
                                                    [4r+1] LOCK_LOST, [4r+2] VREG_TIMEOUT,
                                                    [4r+3] REFUSED; [12+r] SWITCH_TIMEOUT
0x524  DVFS_DONE          W1C    0x0          -     [2:0] rail finished a transition
0x528  PLL_LOCK_TIMEOUT   RW     0x64         DVFS  [15:0] microseconds
0x52C  VREG_TIMEOUT       RW     0xC8         DVFS  [15:0] microseconds
0x600  OPP_VCODE[r][e]    RW     see below    DVFS  [7:0] regulator code
0x604  OPP_PLL[r][e]      RW     see below    DVFS  [5:0] REFDIV, [19:8] FBDIV, [26:24] POSTDIV
0x608  OPP_LIMIT[r][e]    RW     see below    DVFS  [15:0] meter LO, [31:16] meter HI
====== ================== ====== ============ ===== ==========================================

Rails are 0 COMPUTE, 1 NOC, 2 SOC. The OPP table entry e of rail r is at
0x600 + 0x80 r + 0x10 e, e = 0..7. An accepted OPP_REQ write pulses
``dvfs_cfg_o.opp_we`` for its rail, even when the value is unchanged.

The OPP table resets to the reset table of the DVFS section: REFDIV 1 and
POSTDIV 2 in every entry, FBDIV 2 + e on COMPUTE and NOC and 9 on SOC, the
regulator codes and the meter limits (5 % either side of the nominal count
of a 2000-cycle window) listed there.

Thermal
~~~~~~~

====== ================== ====== ============ ===== ==========================================
offset name               access reset        lock  fields
====== ================== ====== ============ ===== ==========================================
0x800  THERM_TRIP[s]      RW     0x40E00C00   THERM [11:0] WARN, [23:12] CRIT, [31:24] HYST;
                                                    s = 0..7, stride 4
0x820  THERM_MAP          RW     0xFFFFFF     THERM sensor s caps rail r when bit 3s + r is 1
0x824  THERM_CAP          RW     0x333        THERM OPP cap on warn, rail r at [4r+2:4r]
0x828  THERM_STAT         RO     -            -     [7:0] WARN, [15:8] CRIT, [23:16] FAULT
0x82C  THERM_CFG          RW     0x2          THERM [1:0] FILTER_SHIFT
0x830  THERM_RANGE        RW     0x0FFF0000   THERM [11:0] LO, [27:16] HI valid sensor codes
0x834  THERM_STALE        RW     0x3E8        THERM [15:0] sample age limit, microseconds
0x840  THERM_TEMP[s]      RO     -            -     [11:0] filtered code; s = 0..7, stride 4
====== ================== ====== ============ ===== ==========================================

AVS
~~~

====== ================== ====== ============ ===== ==========================================
offset name               access reset        lock  fields
====== ================== ====== ============ ===== ==========================================
0x900  AVS_CTRL[r]        RW     0x02040A00   AVS   [0] EN, [15:8] PERIOD microseconds 1 to
                                                    255, [19:16] DOWN_COUNT 1 to 15, [26:24]
                                                    STEP_UP 1 to 7; r = 0..1, stride 4
0x910  AVS_WIN[r]         RW     0x00201008   AVS   [7:0] CRIT, [15:8] LO, [23:16] HI
0x920  AVS_LIMIT[r]       RW     0x00000808   AVS   [4:0] MAX_DOWN, [12:8] MAX_UP
0x930  CPM_MASK           RW     0x0          AVS   [9:0] monitor left out of every sample
0x934  CPM_TIMEOUT        RW     0x4          AVS   [15:0] monitor answer timeout,
                                                    microseconds
0x940  AVS_STAT[r]        RO     0x0          -     [5:0] TRIM applied (two's complement),
                                                    [15:8] MARGIN, [25:16] LIVE, [28] BUSY,
                                                    [29] HOLD
0x950  AVS_ERR            W1C    0x0          -     per rail r at bit 4r: [4r] CRIT, [4r+1]
                                                    CEILING, [4r+2] CPM_TIMEOUT, [4r+3]
                                                    VREG_TIMEOUT
====== ================== ====== ============ ===== ==========================================

Rails are 0 COMPUTE and 1 NOC. A write of AVS_CTRL with PERIOD, DOWN_COUNT
or STEP_UP 0, or of AVS_WIN that breaks CRIT < LO < HI, is refused with
PSLVERR and changes nothing. Every accepted AVS_CTRL write pulses
``avs_cfg_o.ctrl_we`` for its rail, which restarts a loop stopped by a
regulator timeout. Under the AVS lock only an AVS_CTRL write that keeps
PERIOD, DOWN_COUNT and STEP_UP and does not set EN from 0 is accepted (see
`Lock groups`_), so the restart and the EN clear remain available. MARGIN is
the minimum of the last sample that had an answer, and LIVE the monitors
that sample requested. The AVS registers reset with ``core_rst_n`` like the
rest of the register file.

Droop
~~~~~

====== ================== ====== ============ ===== ==========================================
offset name               access reset        lock  fields
====== ================== ====== ============ ===== ==========================================
0xA00  DROOP_CTRL         RW     0x10100000   DROOP [7:0] EN per cluster, [8] EVT_IE,
                                                    [23:16] HOLD 0 to 255, [31:24] STEP 8 to
                                                    255 (divided periods)
0xA04  DROOP_LIMIT        RW     0x32         DROOP [15:0] LIMIT, stuck detector limit in
                                                    microseconds, 1 to 65535
0xA08  DROOP_STAT         RO     -            -     [7:0] STRETCHING, [15:8] LEVEL
0xA0C  DROOP_ERR          W1C    0x0          -     [7:0] STUCK per cluster
0xA20  DROOP_MARGIN[n]    RW     0x8          DROOP [7:0] margin in regulator code steps;
                                                    n = 0..7, stride 4
0xA40  DROOP_CNT[n]       RW     0x0          -     [15:0] droop events counted (0xFFFF
                                                    saturated); n = 0..7, stride 4
====== ================== ====== ============ ===== ==========================================

Cluster n of every field and array is CLn. The droop registers drive
``droop_cfg_o`` and reset with ``core_rst_n``, so only a cold reset returns
them to the values above, and a warm reset leaves the protection running.
DROOP_STAT reads the live ``droop_stat_i.stretching`` and
``droop_stat_i.level`` (the synchronized detector outputs). A
``droop_stat_i.stuck_evt`` bit sets its STUCK bit.

DROOP_CNT[n] reads ``droop_stat_i.count[n]``, because the count itself is
kept in shp_droop. Any accepted write of DROOP_CNT[n] clears it, whatever
the data. The write pulses ``droop_cfg_o.cnt_clr[n]`` for one cycle, in the
cycle after the write takes effect. A clear and a counted event in the same
cycle leave the count at 1.

Power capping
~~~~~~~~~~~~~

====== ================== ====== ============ ===== ==========================================
offset name               access reset        lock  fields
====== ================== ====== ============ ===== ==========================================
0xB00  PCAP_CTRL          RW     0x14440A00   PCAP  [7:0] EN per cluster, [15:8] PERIOD
                                                    microseconds 1 to 255, [19:16]
                                                    RELEASE_COUNT 1 to 15, [23:20] HYST 1 to
                                                    15, [31:24] TIMEOUT microseconds 1 to 255
0xB04  PCAP_ERR           W1C    0x0          -     [7:0] CEILING, [15:8] TIMEOUT, [23:16]
                                                    OVERRUN, one bit per cluster each
0xB20  PCAP_ENERGY[e]     RW     0x10         PCAP  [7:0] energy per activity unit at COMPUTE
                                                    OPP e; e = 0..7, stride 4
0xB40  PCAP_BUDGET[n]     RW     0xFFFFFFFF   PCAP  [31:0] budget per sample period, in the
                                                    units of the estimate; n = 0..7, stride 4
0xB60  PCAP_STAT[n]       RO     0x0          -     [2:0] LEVEL, [7:4] RUN, [8] BUSY;
                                                    n = 0..7, stride 4
0xB80  PCAP_EST[n]        RO     0x0          -     [31:0] estimate of the last answer;
                                                    n = 0..7, stride 4
====== ================== ====== ============ ===== ==========================================

The power-capping registers drive ``pcap_cfg_o`` and reset with
``core_rst_n``, so a warm reset leaves capping running. A write of
PCAP_CTRL with PERIOD, RELEASE_COUNT, HYST or TIMEOUT 0 is refused with
PSLVERR and changes nothing. PCAP_STAT reads the live
``pcap_stat_i.cl[n]``: LEVEL is the cluster's cap level, RUN the judged
windows counted toward a release and BUSY is 1 while the request is up or
its synchronized answer has not yet fallen. PCAP_EST[n] reads
``pcap_stat_i.estimate[n]``. Each ``pcap_stat_i.err_evt`` bit sets its
PCAP_ERR bit, registered once in shp_regs like the droop events, and the
PCAP interrupt cause.

Configuration outputs
---------------------

Every RW register outside the always-on window drives its unit directly from
its flops (``pd_cfg_o``, ``clk_cfg_o.failover_div``, ``mon_cfg_o``,
``dvfs_cfg_o``, ``therm_cfg_o``, every field of ``avs_cfg_o`` but
``ctrl_we``, every field of ``droop_cfg_o`` but ``cnt_clr``, and
``pcap_cfg_o``), so a new
value reaches the unit in the cycle after the write. Meter settings change
only while the meter is disabled, which the refused-value rule above
enforces.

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
second cycle of step 6, 7 cycles after the word 0 request rises. Step 6 then takes at most 16 cycles plus the time the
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
0 CLOCK   [14:8]       boot divider, valid 4 to 64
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
boot divider outside 4 to 64   OTP trim, divider 4                          DIV_INVALID
word 1 read error              empty list                                   LIST_ERR
word 1 timeout (64 cycles)     empty list                                   LIST_TIMEOUT
============================== ============================================ ===================

The pre-divider output is timed at 375 MHz at most, the RO at 1.5 GHz
divided by 4. We therefore refuse a divider below 4 from OTP and from
RO_DIV, whatever the trim, rather than time the pre-divided RO at up to
1.5 GHz. This also bounds the SYS sequencer, which runs on the pre-divided
RO while the reference is lost. The trimmed RO runs at 1 GHz (250 MHz after
the divider), and the ring oscillator must stay at or below 1.5 GHz at every
trim code, because a trim code is not checked.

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
write to a read-only register, RST_REQ = 3 and RO_DIV outside 4 to 64, and
in those cases changes nothing. shp_regs has already refused strobes, locked
groups and read-only targets before the crossing.

================ ==============================================================
register         effect of a write
================ ==============================================================
RST_REQ          1 or 2 requests a cold or warm reset from shp_rst
                 (``sw_rst_req_o``, one-cycle ``sw_rst_req_valid_o``)
RST_CFG          drives ``rst_wdog_cold_o`` and ``rst_dbg_cold_o``
RST_STAGE_CYCLES drives ``rst_stage_cycles_o``
SYS_MODE         starts a mode change (next section)
RO_TRIM          drives ``ro_trim_o`` from the next cycle
RO_DIV           drives ``ro_div_o`` from the next cycle
================ ==============================================================

The reset request of RST_REQ is passed to shp_rst 32 ``ref_clk`` cycles after
the write has been answered. A cold reset asserts ``core_rst_n``, and
without the delay it could cut off the APB transfer that asked for it. The
delay covers the return of the acknowledge for ``sys_clk`` down to about
15 MHz.

System mode
-----------

The mode FSM runs on ``ref_clk`` under ``aon_rst_n``. It takes SYS_MODE
requests and wake events, moves the chip between ACTIVE, IDLE, SLEEP and
OFF, and brings it back from a hot shutdown. It changes domain targets only
through ``pd_req_o`` with source REQ_MODE, so every step passes the
scheduler's checks and the domain controllers' cancel rules.

We read the domain side through a snapshot crossing. The FSM asks for a
snapshot, and the ``sys_clk`` side answers with one coherent copy of the
target, the domain states, ``idle_ack_i``, ``clk_stopped_i`` and
``clk_running_i``. Every wait below is a loop of snapshots that ends on the
first copy meeting its condition. A copy takes 4 to 5 ``sys_clk`` plus 4 to
5 ``ref_clk`` cycles from its launch. A copy launched in the first cycle of
a state is discarded, so every copy that a state acts on was taken after
the state was entered. The per-domain terms used below are:

- *down*: the domain is OFF or FAULT;
- *up*: the domain is NORMAL or FAULT, or one of its parents is in FAULT
  (so it is held off and will not power up);
- *normal*: the domain is NORMAL.

Modes
~~~~~

.. list-table::
   :header-rows: 1

   * - Mode
     - Domain set
     - Entry
     - Exit
   * - IDLE
     - IDLE_MASK domains that are NORMAL and on in the target at entry
     - Q-Channel stop (``idle_req_o``), then the clocks stop
       (``idle_clk_stop_o``)
     - clocks restart, then the Q-Channels leave through Q_EXIT
   * - SLEEP
     - SLEEP_MASK domains that are on in the target at entry
     - retention forced on for the set (``sleep_ret_o``), then the set is
       powered down
     - the pre-entry targets are requested directly and the set powers up
       with its retention restore
   * - OFF
     - every domain
     - every domain powered down through the SYSTEM_OFF row, then the PLLs
       parked (``pll_park_o``)
     - PLLs restored, every domain on, the release chain, then the
       pre-entry targets as a power-down request after MGMT is released

At the start of every entry the FSM takes a snapshot and keeps its target as
the *pre-entry targets*. IDLE_MASK and SLEEP_MASK are read at that moment
only, so a later write affects the next entry. An exit restores the
pre-entry targets. An OFF exit powers NOC up from OFF, so the release chain
runs as a group power-up and waits for every member whose target is on,
including one still in OFF waiting for its rush token. MGMT is released in
the last stage and OFF_RESTORE follows that release, so every domain that is
not held off ramps to NORMAL for ALL_ON, and those off in the pre-entry
targets then power down again. After an aborted OFF entry NOC is usually
still NORMAL, so no chain runs. A domain that was off in the pre-entry
targets then ramps only if it is granted a rush token before OFF_RESTORE
turns its target off again, and otherwise stays OFF and moves no pin. Which
of these domains ramp depends on the token order and is left free.
``mode_busy_o`` is 1 while the FSM is outside ACTIVE and
the cold wait (the same states that record WAKE_CAUSE). It also rises with
the acknowledge of an accepted SYS_MODE write of IDLE, SLEEP or OFF, one
cycle before the FSM leaves ACTIVE, so it never drops between an exit and
an entry written in the first cycle back in ACTIVE. It crosses like the
other levels below. shp_regs ORs it with its own hold (see `SYS_MODE
writes`_) into ``mode_busy_i`` of shp_pd_sched, which refuses PD_REQ_SET and
PD_REQ_CLR while that is 1 (PD_ERR.STATE, SRC firmware).

A domain of the IDLE set can still leave NORMAL during IDLE, for example
through a hot shutdown. Such a domain keeps its clocks stopped and its
channel belongs to its domain controller, so IDLE_STOP and IDLE_RUN count a
domain of the set that is no longer NORMAL as done.

States
~~~~~~

SYS_STAT.MODE is the mode last entered. It reads ACTIVE during an entry and
the mode being left during an exit. REQUESTED is the mode the FSM is heading
for, and the SYS_MODE register reads the same value.

.. list-table::
   :header-rows: 1

   * - State
     - Outputs
     - Leaves when
     - MODE, REQUESTED, busy bit
   * - ACTIVE
     - all 0
     - accepted SYS_MODE write of IDLE, SLEEP or OFF: SNAPSHOT
     - ACTIVE, ACTIVE, none
   * - SNAPSHOT
     - all 0
     - a snapshot: the pre-entry targets and the domain set are taken, and
       the first entry state of the mode follows
     - ACTIVE, requested mode, ENTRY
   * - IDLE_QUIESCE
     - ``idle_req_o`` = set
     - ``idle_ack_i`` is 1 for every domain of the set: IDLE_STOP
     - ACTIVE, IDLE, ENTRY
   * - IDLE_STOP
     - ``idle_req_o``, ``idle_clk_stop_o`` = set
     - ``clk_stopped_i`` is 1 for every domain of the set that is normal:
       IDLE
     - ACTIVE, IDLE, ENTRY
   * - IDLE
     - as IDLE_STOP
     - wake: IDLE_RUN
     - IDLE, IDLE, none
   * - IDLE_RUN
     - ``idle_req_o`` = set
     - ``clk_running_i`` is 1 for every domain of the set that is normal:
       IDLE_EXIT; hot shutdown: HOT_IDLE
     - IDLE, ACTIVE, EXIT
   * - IDLE_EXIT
     - all 0
     - ``idle_ack_i`` is 0 for every domain of the set: ACTIVE
     - IDLE, ACTIVE, EXIT
   * - SLEEP_REQ
     - ``sleep_ret_o`` = set, request exact, mask = pre-entry targets
       without SLEEP_MASK
     - accepted: SLEEP_DOWN; refused: ACTIVE (abort REFUSED)
     - ACTIVE, SLEEP, ENTRY
   * - SLEEP_DOWN
     - ``sleep_ret_o``
     - every domain of the set is down: SLEEP
     - ACTIVE, SLEEP, ENTRY
   * - SLEEP
     - ``sleep_ret_o``
     - wake: SLEEP_RESTORE
     - SLEEP, SLEEP, none
   * - SLEEP_RESTORE
     - ``sleep_ret_o``, request exact, mask = pre-entry targets
     - accepted: SLEEP_UP; refused: sent again
     - SLEEP, ACTIVE, EXIT
   * - SLEEP_UP
     - ``sleep_ret_o``
     - every domain of the set is up: ACTIVE
     - SLEEP, ACTIVE, EXIT
   * - OFF_REQ
     - request exact, mask 0 (SYSTEM_OFF)
     - accepted: OFF_DOWN (never refused, see Aborts below)
     - ACTIVE, OFF, ENTRY
   * - OFF_DOWN
     - none
     - every domain is down: OFF_PARK
     - ACTIVE, OFF, ENTRY
   * - OFF_PARK
     - ``pll_park_o`` 1
     - ``pll_parked_i`` 1: OFF
     - ACTIVE, OFF, ENTRY
   * - OFF
     - ``pll_park_o`` 1
     - wake: OFF_UNPARK
     - OFF, OFF, none
   * - OFF_UNPARK
     - ``pll_park_o`` 0
     - ``pll_parked_i`` 0: OFF_ALL_ON
     - OFF, ACTIVE, EXIT
   * - OFF_ALL_ON
     - request exact, mask all ones
     - accepted: OFF_MGMT; refused: sent again
     - OFF, ACTIVE, EXIT
   * - OFF_MGMT
     - none
     - MGMT is normal and ``mgmt_released_i`` is 1, or MGMT is up but not
       normal: OFF_RESTORE
     - OFF, ACTIVE, EXIT
   * - OFF_RESTORE
     - request ``exact`` 0, ``power_off`` 1, mask = domains off in the
       pre-entry targets (skipped when there are none)
     - answered: ACTIVE
     - OFF, ACTIVE, EXIT
   * - HOT_IDLE
     - ``idle_req_o`` = set
     - no domain of the set is normal: HOT_WAIT
     - mode being left, OFF, none
   * - HOT_WAIT
     - ``pll_park_o`` kept if it was 1
     - ``hot_shutdown_done_i`` 1: HOT_PARK
     - mode being left, OFF, none
   * - HOT_PARK
     - ``pll_park_o`` 1
     - ``pll_parked_i`` 1: HOT_OFF
     - OFF, OFF, none
   * - HOT_OFF
     - ``pll_park_o`` 1
     - ``therm_cool_i`` 1 and a wake counted in HOT_OFF: HOT_BOOT
     - OFF, OFF, none
   * - HOT_BOOT
     - ``pll_park_o`` 1, ``therm_boot_req_o`` for one cycle
     - ``cold_rst_i``: cold wait
     - OFF, OFF, none
   * - cold wait
     - all 0 (``idle_req_o`` one cycle after ``idle_clk_stop_o``)
     - ``cold_rst_i`` 0 and no request in the crossing: ACTIVE
     - ACTIVE, ACTIVE, none

Every request is held until ``pd_rsp_i.done``. The SYSTEM_OFF row is valid
only for REQ_MODE and REQ_HOT, so OFF_REQ needs that rule in shp_pd_sched.

``pll_park_o`` is a four-phase handshake with shp_dvfs. It rises only while
``pll_parked_i`` is 0 and falls only while ``pll_parked_i`` is 1. While it is
1, shp_dvfs parks every slice that runs on a PLL on the reference (SYS
included), disables the PLLs, lowers each rail to the regulator code of its
OPP 0 and raises ``pll_parked_i``. When it falls, shp_dvfs raises each rail
to its pre-entry OPP voltage, locks its PLL at that OPP, moves the slices
back and drops ``pll_parked_i``. sys_clk keeps running on the reference the
whole time.

``idle_req_o``, ``idle_clk_stop_o``, ``sleep_ret_o`` and ``pll_park_o``
leave through a register on ``ref_clk`` and a two-flop synchronizer on
``sys_clk`` (reset by ``core_rst_n``), so they reach the ``sys_clk`` units 2
to 3 ``sys_clk`` cycles after the FSM moves. The FSM holds the domain set
steady while these outputs are up, so each bit crosses on its own.

``sleep_ret_o`` is ORed into RET_EN and clears SRAM_OFF for its domains at
the top, so the set saves its state and its SRAM pins go to retention. It is
set before the SLEEP request is raised and held until the exit or the abort
has ended. In the hot path it is held until the cold reset.

``idle_clk_stop_o`` is ORed into ``clk_stop_req_i`` of shp_clkgen. It rises
only after the Q-Channels of its domains have stopped and falls at least
one ``ref_clk`` cycle before ``idle_req_o``, so a device never has to answer
a Q-Channel request without its clock. This also holds for a cold reset.

SYS_MODE writes
~~~~~~~~~~~~~~~

A write is answered in the cycle it arrives, like every window access. A
refused write ends with PSLVERR and changes nothing.

.. list-table::
   :header-rows: 1

   * - FSM
     - Written
     - Outcome
   * - boot not done (SYS_STAT.BOOT_DONE 0), or HOT set
     - any
     - refused
   * - entry or exit in progress (ENTRY or EXIT set)
     - any
     - refused
   * - ACTIVE
     - ACTIVE
     - accepted, no transition, SYS_MODE event
   * - ACTIVE
     - IDLE, SLEEP or OFF
     - accepted, the entry starts in the next cycle; ABORT is cleared
   * - IDLE, SLEEP or OFF entered
     - ACTIVE
     - accepted, the exit starts in the next cycle (a firmware wake, no
       WAKE_CAUSE bit)
   * - IDLE, SLEEP or OFF entered
     - IDLE, SLEEP or OFF
     - refused

Once an entry write has been accepted, every later firmware PD_REQ_SET or
PD_REQ_CLR is refused (PD_ERR.STATE, SRC firmware, no target changes) until
the FSM is back in ACTIVE. This holds however soon the power request
follows, including a PD_REQ access whose setup phase is the first cycle
after the SYS_MODE access, because shp_regs sets a hold in the cycle after
the acknowledge reaches ``sys_clk``, one cycle before PREADY. The hold ends
once the crossed ``mode_busy_o`` has been seen 1, after which the busy level
alone decides. A SYS_MODE event also ends it, for an entry aborted before
its busy level could be seen on a slow ``sys_clk``, but only once the hold
has lasted MODE_HOLD_MIN (8) ``sys_clk`` cycles. An event that arrives
sooner is kept and ends the hold then. The event of an earlier transition
(the exit before the entry, or ACTIVE written in ACTIVE just before it) can
reach ``sys_clk`` after the acknowledge of the entry, and the minimum keeps
such an event from ending the hold before the busy level of the new entry
has crossed. A refused SYS_MODE write, and ACTIVE written in ACTIVE, refuse
nothing.

A power request is taken again once the FSM is back in ACTIVE. The busy
level falls on ``sys_clk`` before PREADY of a SYS_STAT read that shows
ACTIVE with ENTRY and EXIT clear, and before ``irq_o`` rises for the
SYS_MODE event of the exit or abort, so the first PD_REQ_SET or PD_REQ_CLR
written after either is accepted.

Wake sources
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Source
     - WAKE_EN, WAKE_CAUSE bit
     - Event
   * - wake pin (``wake_pin_i``)
     - 0
     - rising edge, after a two-flop synchronizer on ``ref_clk``
   * - host wake (``host_wake_i``)
     - 1
     - rising edge, after a two-flop synchronizer on ``ref_clk``
   * - AON timer
     - 2
     - the microsecond tick that takes AON_TIMER from 1 to 0
   * - device activity (``lpi_wake_i``)
     - 3
     - ``lpi_wake_i`` is 1, after a two-flop synchronizer, for a domain of
       the IDLE or SLEEP set (level)

The wake pin and host wake are sampled, not captured, so each must stay low
for at least two ``ref_clk`` periods (20 ns) and then high for at least two
periods to make an edge. Shorter pulses can be missed. The FSM takes a
counted event in the cycle it is seen, at most 4 ``ref_clk`` cycles after
such an edge. In SLEEP_REQ and OFF_REQ, once the request has been raised,
the abort is recorded then and the FSM moves when the request is answered.

shp_lpi reports device activity only for a powered domain whose Q-Channel is
stopped, so the device source wakes IDLE, and wakes SLEEP only from a domain
of the set that has not yet powered down. Once SLEEP is entered every domain
of the set is down, so device activity can abort a SLEEP entry but cannot
end SLEEP. Device activity does not apply to OFF.

An event counts when its WAKE_EN bit is 1. A counted event sets its
WAKE_CAUSE bit in every FSM state but ACTIVE and the cold wait. It is taken as a wake in the
entry states (abort) and the entered modes (exit), and in HOT_OFF, and is
ignored during an exit. WAKE_CAUSE bits are sticky until written with 1,
and a set in the same cycle as the clear wins.

Aborts
~~~~~~

A wake, a deny of a domain of the set or a warm reset during an entry aborts
it. The first cause seen is recorded in SYS_STAT.ABORT, together with the
domain for a deny, and the FSM leaves for the exit path from the nearest
safe point. The domain controllers then end their own sequences by the
cancel rules (nearest safe state, never mid-sequence).

.. list-table::
   :header-rows: 1

   * - Abort in
     - Path
   * - SNAPSHOT
     - ACTIVE, nothing was changed
   * - IDLE_QUIESCE, IDLE_STOP
     - IDLE_RUN, IDLE_EXIT, ACTIVE
   * - SLEEP_REQ, first cycle
     - ACTIVE before the request is raised, nothing was changed
       (``sleep_ret_o`` drops)
   * - SLEEP_REQ, later
     - the request is answered first; accepted: SLEEP_RESTORE, SLEEP_UP,
       ACTIVE; refused: ACTIVE
   * - SLEEP_DOWN
     - SLEEP_RESTORE, SLEEP_UP, ACTIVE
   * - OFF_REQ, first cycle
     - ACTIVE before the request is raised, nothing was changed
   * - OFF_REQ, later
     - the request is answered first, then OFF_ALL_ON and the rest of the
       OFF exit
   * - OFF_DOWN
     - OFF_ALL_ON and the rest of the OFF exit
   * - OFF_PARK
     - waits for ``pll_parked_i``, then OFF_UNPARK and the rest of the OFF
       exit

An aborted OFF entry returns like an OFF exit, because MGMT may already be
in reset and must boot from BOOTROM. A refused SLEEP request changes no
target, so that abort ends in ACTIVE at once.

The OFF request is never refused. It asks for every domain off from
REQ_MODE, so no parent check can fail and the SYSTEM_OFF row matches. The
scheduler would refuse it only under a hot shutdown, and the hot level
reaches the FSM no later than the answer, so the hot path is taken first.
The assertion ``OffRequestAccepted_A`` of shp_aon_mode checks this, so a
later change to the scheduler that makes the refusal possible fails at
once.

An aborted SLEEP or OFF entry changes the target of every domain of the set
in one cycle, the cycle in which the scheduler writes the exit target
(SLEEP_RESTORE, or OFF_ALL_ON). Each domain controller takes the new target
at its next edge and ends its sequence by the cancel rules. That edge falls
within these bounds after the abort's source edge at the pins:

.. list-table::
   :header-rows: 1

   * - Bound
     - ``ref_clk`` cycles
     - plus ``sys_clk`` cycles
   * - earliest
     - 1
     - 7
   * - latest
     - 8
     - 48

The source edge is:

- for a wake pin or host wake, the first rising edge after the entry write
  was accepted;
- for device activity, the edge that stops the channel of a domain of the
  set while its QACTIVE (or PACTIVE bit 3) is high, that is QACCEPTn
  falling (or PACCEPT rising), or QACTIVE rising on a channel that is
  already stopped;
- for a deny, the rise of QDENY (or PDENY) of the denying domain.

The earliest bound is the two-flop synchronizer of the wake input, the
request crossing (3 ``sys_clk`` cycles) and the scheduler pipeline (3
cycles), with the controller's own edge. The latest bound adds the rest of
the synchronizer and the count (4 ``ref_clk`` cycles), the FSM and request
registers, a request that must first be answered in SLEEP_REQ or OFF_REQ
(at most 15 cycles, and 2 ``ref_clk`` cycles back), the arbitration limit
of 15 cycles and the deny collection and handshake. A controller
therefore:

- takes no forward step of its power-down (the quiesce request, ISO_EN,
  SAVE or POWEROFF) after the latest bound. QREQn and the P-Channel pins
  may follow the controller by up to 3 ``sys_clk`` cycles through shp_lpi;
- takes no step back (ISO_OFF, QREQn high, PSTATE back to ON, or the
  trickle switch of the full power-up) before the earliest bound;
- stops in ISO_EN or SAVE only if it entered ISO_EN no more than 2 cycles
  (3 with a retention save) before the earliest bound, because those
  states last a fixed number of cycles and would otherwise have reached
  POWEROFF.

A domain whose power-down had not reached POWEROFF when the target reached
it unwinds to NORMAL, and one past POWEROFF completes a full power-up, as
the cancel rules state. An IDLE entry changes no target and a warm reset
comes through the release chain, so neither has such a window. A refused
entry moves no pin.

A deny is a ``pd_deny_evt_i`` or ``lpi_denied_i`` pulse of a domain of the
set, seen after SNAPSHOT. Both are ``sys_clk`` pulses, collected in
a ``sys_clk`` register and carried to ``ref_clk`` by a handshake, so none is
lost. ABORT_DOMAIN is the lowest denying index of the first collected word
that holds a domain of the set.

Every end of a transition raises the SYS_MODE event (``irq_evt_o``,
IRQ_STATUS bit 9): an entry reaching its mode, an exit or an abort reaching
ACTIVE, and an accepted write of ACTIVE in ACTIVE. A cold reset, the cold
wait and the boot after it raise none, whatever the events before the
reset.

Hot shutdown
~~~~~~~~~~~~

``hot_shutdown_i`` (synchronized) takes the FSM out of any state but the
cold wait. SYS_STAT.HOT is set and SYS_MODE writes are refused. From ACTIVE
and from every state that holds no request the FSM goes to HOT_WAIT at once,
and REQUESTED reads OFF.

#. A request of the FSM still in the crossing is answered first. From
   IDLE_QUIESCE, IDLE_STOP, IDLE and IDLE_RUN the FSM goes through IDLE_RUN,
   which drops ``idle_clk_stop_o`` so the clocks restart, to HOT_IDLE.
   There ``idle_req_o`` stays up until no domain of the set is normal. A
   channel whose device never answered is then forced to Q_STOPPED by
   shp_lpi and held there, and the forced power-down of the domain
   controller starts from it. A hot shutdown in IDLE_EXIT waits for the
   channels to leave as in an ordinary exit.
#. HOT_WAIT: the scheduler's REQ_HOT request takes every domain down. The
   FSM waits for ``hot_shutdown_done_i``.
#. HOT_PARK: the PLLs are parked as in OFF (``pll_park_o`` 1, wait for
   ``pll_parked_i``). MODE reads OFF from here. A park that was already
   raised when the hot shutdown came (OFF_PARK, OFF) is kept through
   HOT_WAIT.
#. HOT_OFF: the FSM waits until ``therm_cool_i`` reads 1 and an enabled wake
   event has been counted in HOT_OFF (the two may come in either order).
#. HOT_BOOT: ``therm_boot_req_o`` pulses for one cycle. shp_rst runs a cold
   reset with RST_CAUSE thermal, and the cold wait below ends the hot path.

A crit during an OFF entry therefore ends in the hot path and not in OFF,
and a crit in OFF goes straight through HOT_WAIT to HOT_OFF, because the
PLLs are already parked.

Resets
~~~~~~

- A cold reset (``cold_rst_i``) moves the FSM from any state to the cold
  wait. Every mode output drops at once, except ``idle_req_o``, which falls
  one cycle after ``idle_clk_stop_o``. SYS_MODE and SYS_STAT return to
  ACTIVE, and HOT and the busy bits clear. A request still in the crossing
  is answered and dropped. The FSM returns to ACTIVE once ``cold_rst_i``
  has fallen, and the boot sequence reruns from step 8. A mode request that
  was in the crossing when ``core_rst_n`` asserted reaches the scheduler
  again after the release, ahead of the boot's ALL_ON, so it is overridden.
- A brownout or POR resets the FSM with the rest of the unit.
- A warm reset (``warm_rst_i``, synchronized) sets SYS_MODE to ACTIVE. In
  an entry (SNAPSHOT, IDLE_QUIESCE, IDLE_STOP, SLEEP_REQ, SLEEP_DOWN,
  OFF_REQ, OFF_DOWN, OFF_PARK) it aborts the entry with ABORT WARM and takes
  the abort path of that state (see Aborts). In IDLE, SLEEP or OFF it starts
  the exit. From an IDLE entry and from IDLE the FSM goes to IDLE_RUN at
  once, so the clocks restart and the release chain of shp_rst, which waits
  for running clocks, can finish. It is ignored during an exit and in the
  hot path, and sets no WAKE_CAUSE bit.

Ports
~~~~~

Ports of shp_aon_ctl for the system mode. Domain vectors are ``dom_vec_t``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Clock
     - Meaning
   * - ``wake_pin_i``, ``host_wake_i``
     - in
     - async
     - wake inputs
   * - ``pd_req_o``, ``pd_src_o``, ``pd_rsp_i``
     - out, out, in
     - sys_clk
     - boot and mode requests to shp_pd_sched (REQ_BOOT, REQ_MODE)
   * - ``pd_target_i``, ``pd_state_i``
     - in
     - sys_clk
     - scheduler target and domain states
   * - ``idle_req_o``, ``idle_ack_i``
     - out, in
     - sys_clk
     - IDLE stop request to shp_lpi and its answer
   * - ``idle_clk_stop_o``
     - out
     - sys_clk
     - ORed into ``clk_stop_req_i`` of shp_clkgen
   * - ``clk_stopped_i``, ``clk_running_i``
     - in
     - sys_clk
     - shp_clkgen, every clock of the domain gated or running
   * - ``sleep_ret_o``
     - out
     - sys_clk
     - ORed into RET_EN, clears SRAM_OFF, for the SLEEP set
   * - ``pd_deny_evt_i``, ``lpi_denied_i``
     - in
     - sys_clk
     - one-cycle denies of the domain controllers and of shp_lpi
   * - ``lpi_wake_i``
     - in
     - sys_clk
     - device activity of a stopped domain, from a register of shp_lpi
       (``wake_o``)
   * - ``pll_park_o``, ``pll_parked_i``
     - out, in
     - sys_clk
     - park handshake with shp_dvfs (``aon_park_i``, ``aon_parked_o``)
   * - ``mode_busy_o``
     - out
     - sys_clk
     - mode FSM outside ACTIVE or an entry write accepted, to
       ``mode_busy_i`` of shp_regs, which drives ``mode_busy_i`` of
       shp_pd_sched
   * - ``hot_shutdown_i``, ``hot_shutdown_done_i``
     - in
     - sys_clk
     - hot shutdown level and its completion, from shp_pd_sched
   * - ``therm_cool_i``
     - in
     - sys_clk
     - shp_therm: every sensor below crit minus hysteresis, no crit active
   * - ``therm_boot_req_o``
     - out
     - ref_clk
     - one-cycle request to shp_rst for a cold reset with cause thermal
   * - ``warm_rst_i``
     - in
     - sys_clk
     - shp_rst warm reset in progress
   * - ``cold_rst_i``, ``mgmt_released_i``
     - in
     - ref_clk
     - shp_rst cold reset in progress, MGMT CPU out of reset

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Running
     - Arrives
     - Outcome
   * - boot request in the crossing
     - mode request
     - the crossing is shared; the mode request waits until the boot
       request is answered (and the other way round)
   * - entry
     - wake, deny and warm reset in one cycle
     - wake is recorded in ABORT, then deny, then warm reset
   * - any
     - cold reset and anything else
     - the cold reset wins
   * - any but the cold wait
     - hot shutdown and a wake or warm reset
     - the hot shutdown wins
   * - an accepted SYS_MODE write of IDLE, SLEEP or OFF, then any state
       but ACTIVE and the cold wait
     - PD_REQ_SET or PD_REQ_CLR
     - refused by shp_pd_sched (PD_ERR.STATE, SRC firmware), no target
       changes, whatever the number of cycles between the two accesses
       (`SYS_MODE writes`_)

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
exit is requested at the entry to NORMAL. ISO_OFF is entered only when a
power-down is unwound; a power-up drops isolation and the reset hold
together at the entry to RESET.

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
     - 0, see below
     - 0
     - 1
     - count done, ``parents_normal_i`` and the clocks ready (below): RESET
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
     - 1
     - 0
     - 1
     - ``rst_released_i``: RESTORE if a save is valid, else NORMAL.
       ``trim_fault_i`` with the reset still held: CLK_STOP (trim fault)
   * - RESTORE (6)
     - 1
     - 1
     - 0
     - 0
     - 1
     - 0
     - 1
     - two cycles: NORMAL
   * - NORMAL (8)
     - 1
     - 1
     - 0
     - 0
     - 0
     - 0
     - 0
     - target off, ``children_off_i``, ``q_running_i`` (or ``force_i`` and
       ``q_stopped_i``), ``clk_running_i``, P-Channel at ON, no backoff (or
       ``force_i``): QUIESCE
   * - QUIESCE (9)
     - 1
     - 1
     - 0
     - 0
     - 0
     - 1 after the P step
     - 0 in the P step, else 1
     - P step done (clusters), then ``q_stopped_i``: CLK_STOP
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
     - one cycle: OFF, or FAULT at the end of a trim fault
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
  chain ack, so the clocks run under reset during the power-good count. The
  domain is still isolated and its resets are held, so a running clock
  changes no state there. ``clk_stop_req_o`` rises again once
  ``clk_running_i`` has read 1, and the state leaves once ``clk_stopped_i``
  is 1, with or without a valid save. The reset release, and the restore
  pulse where there is one, then run with the clocks gated, the resets leave
  on any edge of the undivided source, and the clocks restart once, at
  NORMAL. PWRGOOD_CNT at its reset value of 64 covers both handshakes on
  the reference.
- ``clk_stop_arm_o`` is 1 in QUIESCE and stays 1 in CLK_STOP, so that it
  overlaps ``clk_stop_req_o``. The two are synchronized separately in each
  slice, and a gap between them would let a clock pulse through after the
  device has accepted.
- ``q_stop_req_o`` is 0 only in NORMAL. PD_STAT reads NORMAL from the cycle
  the Q-Channel exit is requested. The controller does not wait for the
  device's QACCEPTn, but it starts an ordinary power-down from NORMAL only
  while ``q_running_i`` is 1, so a new quiesce never overlaps an unfinished
  exit. This also holds a power-down while the domain is stopped for IDLE
  mode or a warm reset. A forced power-down may also start from a stopped
  channel (see the power-down order).
- ``token_hold_o`` is 1 from the entry to TRICKLE until the power-good count
  expires. It is also 1 while a domain in OFF or FAULT holds its token and
  waits for the chains to open. It is 0 everywhere else.
- ``powering_up_o`` is 1 from the entry to TRICKLE until the exit from RESET,
  and drops on any exit to OFF or FAULT. An unwind through ISO_OFF and RESET
  (below) does not raise it.
- NORMAL does not wait for the clock restart after a restore, nor for the
  Q-Channel or P-Channel exit. A power-down then starts only once
  ``clk_running_i`` is 1, so CLK_STOP never acts on a stale gated flag.

Power-up order
~~~~~~~~~~~~~~

From OFF (or FAULT on a retry) with ``target_on_i``, ``token_i`` and
``hold_off_i`` 0, and once both synchronized chain acks are 0. While either
ack is still 1 the controller stays in OFF (or FAULT) with ``token_hold_o``
1, under the switch timeout below.

1. TRICKLE: trickle enable 1, ``token_hold_o`` 1. Wait for the trickle
   chain ack.
2. MAIN: main enable 1. Wait for the main chain ack.
3. WTGOOD: ``clk_stop_req_o`` 0, and 1 again once the clocks have run. The count covers PWRGOOD_CNT cycles from the first
   cycle in which the synchronized main ack reads 1, the cycle before
   WTGOOD, so the state lasts PWRGOOD_CNT - 1 cycles (1 if PWRGOOD_CNT is 0
   or 1) when the parents are already NORMAL and the clocks ready.
   ``token_hold_o`` drops when the count expires. The state then waits for
   ``parents_normal_i`` and the clocks.
4. RESET: isolation off and soft reset hold 0 at the same edge (the reset
   itself leaves at least one slice edge later). ``p_req_state_o`` is
   still OFF or RET. Wait for ``rst_released_i``.
5. RESTORE, only with a valid save: ``ret_restore_o`` 1 for 2 cycles with
   the clocks gated. The save is then no longer valid.
6. NORMAL: ``q_stop_req_o`` 0, ``clk_stop_req_o`` 0, ``p_req_state_o``
   PST_ON, ``done_evt_o``. The P-Channel request returns to PST_ON at the
   exit from RESET, at the entry to RESTORE or NORMAL.

The SRAM pins return to ``SRAM_NORMAL`` at the entry to RESET (or ISO_OFF
on an unwind).

Power-down order
~~~~~~~~~~~~~~~~

From NORMAL with ``target_on_i`` 0, ``children_off_i`` 1, ``clk_running_i``
1, the channel running (``q_running_i`` 1) and no deny backoff running. With
``force_i`` 1 the backoff is ignored and a channel that shp_lpi has already
stopped (``q_stopped_i`` 1) also counts, because a request that an IDLE
entry left unanswered is forced to Q_STOPPED and never returns to Q_RUN.
RET_EN and SRAM_OFF of the domain are sampled at this point and used for
the whole sequence.

1. QUIESCE. A cluster (``HasPChannel`` 1) first moves its P-Channel:
   ``p_req_state_o`` goes to PST_RET when the domain saves to retention,
   else to PST_OFF, and the state waits for ``p_done_i``. Then, or at
   once for other domains, ``q_stop_req_o`` 1 and ``clk_stop_arm_o`` 1,
   and the state waits for ``q_stopped_i``.
2. CLK_STOP: ``clk_stop_req_o`` 1. Wait for ``clk_stopped_i``.
3. ISO_EN: isolation on, one cycle.
4. SAVE: with RET_EN (and the ``HasRetention`` parameter 1), ``ret_save_o``
   is 1 for the 2 cycles of the state and the save becomes valid. Without
   RET_EN the state lasts one cycle and any earlier save is dropped. When
   SRAM_OFF is not set for the domain, the SRAM pins go to ``SRAM_RET`` at
   the entry to SAVE.
5. POWEROFF: main enable 0, soft reset hold 1, one cycle. When SRAM_OFF is
   set for the domain, the SRAM pins go to ``SRAM_OFF`` at the entry to
   POWEROFF.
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
  (a retry). The token is ignored in the first cycle of a FAULT entered on a
  switch timeout, in which the scheduler still shows the token of the failed
  ramp.

The switch acks are asynchronous pins. Each passes a ``shp_sync_2ff``, so
the state changes at the second or third edge after the ack rises. A
cancelled power-up takes the cancel path below even if its timer expires in
the same cycle.

Trim fault
~~~~~~~~~~

A power-up on a rail with a negative applied trim waits in RESET, with its
reset held, until the rail is back at a trim of 0 or above. The unwind of a
cancelled power-down does not wait (see Reset release on a trimmed rail in
the AVS section). If the regulator does not
answer, that wait would never end, and neither would the request that
started it. ``trim_fault_i`` is 1 for one cycle when a trim step of a rail
on which the domain has a clock ends in a regulator timeout and leaves the
applied trim of that rail below 0. A controller in RESET with
``soft_rst_hold_o`` 1 that sees ``trim_fault_i`` abandons the power-up and
parks the domain in FAULT. A controller in RESET with the reset already
released (the unwind of a cancelled power-down) and a controller in any
other state ignore ``trim_fault_i``.

The domain is still in reset and its Q-Channel is stopped, so there is no
traffic to quiesce. The path uses the states of a cancelled power-up. With
``trim_fault_i`` 1 in cycle t, and ``clk_stopped_i`` 1, the states and pins
are:

.. list-table::
   :header-rows: 1

   * - Cycle
     - State
     - Pins that change at the entry
   * - t+1
     - CLK_STOP
     - none, because ``clk_stop_req_o`` is already 1 from WTGOOD.
       ``powering_up_o`` drops
   * - t+2
     - ISO_EN
     - ``iso_en_o`` 1
   * - t+3
     - SAVE
     - ``sram_pm_o`` SRAM_OFF (no save is made)
   * - t+4
     - POWEROFF
     - main enable 0
   * - t+5
     - FAULT
     - trickle enable 0

CLK_STOP leaves at the first edge at which ``clk_stopped_i`` reads 1, as in
the table, so a late clock report moves the later rows by the same number
of cycles. ``soft_rst_hold_o``, ``clk_stop_req_o`` and ``q_stop_req_o`` stay
1 on the whole path, ``clk_stop_arm_o`` stays 0, and no ``done_evt_o`` or
``timeout_evt_o`` pulses. A valid save is dropped at the entry to FAULT, as
after a switch timeout. The path ignores the target and hold-off, so a
power-down request that arrives on the way finds the domain in FAULT and
takes it to OFF in the next cycle, with ``done_evt_o``.

Only this path enters FAULT from POWEROFF, and the scheduler reports such an
entry as a PD_ERR event (Error events below). Firmware sees PD_ERR.TRIM
with DOMAIN and SRC, the PD_ERR interrupt cause, PD_STAT reading FAULT and
the domain's PD_FAULT bit. PD_DONE is not set.

FAULT is then left as after a switch timeout. A power-down request
acknowledges it to OFF, and a new request that asks for the domain on
retries from TRICKLE with a new token. A request accepted while the domain
is on the way to FAULT that names it on counts as such a retry. The
descendants of the domain are held off while it is in FAULT.

Deny
~~~~

A ``q_denied_i`` pulse in QUIESCE, or ``p_denied_i`` in its P step:

- without ``force_i``: ``deny_evt_o`` pulses, the controller returns to
  NORMAL (``q_stop_req_o`` 0) without ``done_evt_o`` and starts the deny
  backoff. The target is untouched. When DENY_BACKOFF cycles have passed in
  NORMAL the power-down starts again if the target is still off. A target
  that turns on cancels the backoff. ``force_i`` ends the backoff at once.
- with ``force_i``: ``deny_evt_o`` pulses and the controller stays in
  QUIESCE with its request held, because shp_lpi retries a forced deny
  itself and forces the channel after LPI_TIMEOUT. For the P-Channel
  ``deny_evt_o`` pulses at each rise of ``p_denied_i``.

Cancel rules
~~~~~~~~~~~~

A request that is overtaken ends in the nearest safe state.

.. list-table::
   :header-rows: 1

   * - Where the target changes
     - Path
   * - QUIESCE, target on
     - NORMAL (the Q-Channel is released, or in the P step the P-Channel
       request returns to PST_ON; shp_lpi finishes the handshake)
   * - CLK_STOP or ISO_EN, target on
     - ISO_OFF, RESET, NORMAL. The soft reset was never asserted, so RESET
       passes as soon as ``rst_released_i`` reads 1.
   * - SAVE, target on
     - SAVE runs its full length (2 cycles with a save, else 1) and reads
       the target in its last cycle. A target that is on then gives
       ISO_OFF, RESET, NORMAL, as from CLK_STOP. A save made in SAVE is
       dropped and the SRAM pins are ``SRAM_NORMAL`` from the entry to
       ISO_OFF.
   * - POWEROFF or OFF, target on
     - a full power-up from OFF, with a new token
   * - TRICKLE or MAIN, target off or hold-off
     - POWEROFF, OFF
   * - WTGOOD, target off or hold-off
     - CLK_STOP (clocks stopped again), ISO_EN, SAVE without a save,
       POWEROFF, OFF
   * - RESET or RESTORE, target off
     - the power-up completes to NORMAL, then the power-down starts
   * - FAULT, target off
     - OFF

A cancelled power-up keeps an earlier valid save, because the retention
state was never overwritten.

Retention and SRAM pins
~~~~~~~~~~~~~~~~~~~~~~~

One save-valid flag per domain is set in SAVE with RET_EN and cleared by
RESTORE, by a power-down without RET_EN, by FAULT and by an unwind from
SAVE. No restore is issued without a valid save. RESTORE runs after the
reset release with the clocks gated, so the restored values are not
overwritten by the reset and no clock edge reaches them during the pulse.
``ret_save_o`` and ``ret_restore_o`` are each 1 for exactly 2 cycles,
whatever the target does meanwhile. ``sram_pm_o`` changes only at the
entries to SAVE, POWEROFF, RESET, FAULT and the unwind to ISO_OFF, and
holds its value through OFF. It reads ``SRAM_OFF`` only while
``soft_rst_hold_o`` is 1, so a power-down unwound to NORMAL keeps its SRAM
contents.

Cluster P-Channel
~~~~~~~~~~~~~~~~~

With ``HasPChannel`` 1 (clusters 0 to 7) the controller drives
``p_req_state_o`` (``pstate_e``) to its P-Channel controller in shp_lpi,
which reports ``p_done_i`` (the channel accepted and sits in the requested
state) and ``p_denied_i`` (a handshake to PST_OFF or PST_RET was denied,
held until the request changes). Both answers are ignored in the first
cycle after ``p_req_state_o`` changes, where they may still describe the
previous request. The request is PST_OFF after ``core_rst_n``, moves to PST_OFF or
PST_RET at the entry to QUIESCE, and returns to PST_ON at the exit from
RESET or on a return to NORMAL from QUIESCE. With ``HasPChannel`` 0 the
request is PST_ON and the answers are unused. A power-down starts only
while the channel reports done in PST_ON. The P handshake counts as device
quiesce time in the power-down budget.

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
     - ``q_denied_i`` in QUIESCE, or a rise of ``p_denied_i`` in its P step
       (PD_ERR.deny)
   * - ``timeout_evt_o``
     - entry to FAULT on a switch-ack timeout, including a FAULT that fails
       again while it waits for open chains (PD_ERR.timeout)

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
with their source. A firmware request picked while ``mode_busy_i`` is 1 is
refused the same way, because the mode FSM then owns the targets and an
exit restores them. The outcome is decided when the request is picked.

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
of the valid power state table (``PSTATE_ROWS``). A candidate with every
domain off (the SYSTEM_OFF row) passes only from the hot shutdown port, or
from the shp_aon_ctl port with ``aon_src_i`` REQ_MODE. The rule reads the
port as well as the source and the candidate as well as the row, so
firmware and boot can never reach it, not even with a table that lacks the
row or with ``aon_src_i`` naming another source. A request that fails is
dropped whole: the target does not change and ``accepted`` is 0. An empty
or unchanged request that passes is accepted.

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
   * - request fails the state match, is refused during a hot shutdown, or
       is a firmware request refused while the mode FSM is busy
     - ``state`` 1, ``src`` of the request, ``domain`` 31
   * - a domain enters FAULT from POWEROFF (trim fault)
     - ``trim`` 1, ``src`` the domain's ``dom_src_o``, ``domain`` that
       domain
   * - a domain with its target on becomes held off
     - ``dep`` 1, ``src`` of the last accepted request, ``domain`` the held
       domain

A request error is reported at t+3. A trim fault is kept until it is
reported. Trim reports take the first cycle without a request error,
lowest index first, so a lone trim fault in cycle c (the first FAULT cycle)
shows on ``err_evt_o`` in cycle c+2. Its ``src`` is ``dom_src_o`` of the
domain in the cycle before. Held-off reports wait for a cycle without a
request error or a trim report and leave lowest index first. ``deny`` and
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
  limit is ``rush_limit_i``, and any value above 4 is taken as 4. Lowering
  the limit never takes a token back.
- A limit of 0 stops new grants to domains whose target bit was last
  changed by firmware (``dom_src_o`` REQ_FW). Domains turned on by a boot or
  mode request are still granted, one token at a time, so a SLEEP or OFF
  exit cannot stall when firmware has left RUSH_LIMIT at 0 and no processor
  is running to raise it. Among them the arrival order below applies.
- Grants go in arrival order. A domain arrives in the cycle its need appears
  and leaves the queue on its grant or when the need goes. Domains that
  arrive in the same cycle are ordered by level (NOC first) and then by
  index. The need is taken from the target being written in that cycle, so
  a domain that arrives and wins gets its token in the grant of the cycle
  that accepts its request, and ``token_o`` rises together with
  ``target_o``.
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

Hold-off rises one cycle after the parent enters FAULT, so the held-off
report always follows the parent's timeout event, and the parent's trim
report as well, because trim reports go first. After a parent faults
while a child with its target on waits for it, PD_ERR reads DEP and TIMEOUT
with DOMAIN the held child and SRC the source of the last accepted request.
PD_STAT of the child reads OFF with TARGET 1, and its PD_DONE bit is set
because it entered OFF. PD_TARGET is unchanged.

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
mode entry sends its target with ``exact`` 1 from REQ_MODE (every domain
off for OFF). An exit that brings MGMT back sends ALL_ON with ``exact`` 1
and then the pre-entry targets as a power-down list with ``exact`` 0, both
from REQ_MODE, as at boot.

Request source per domain
~~~~~~~~~~~~~~~~~~~~~~~~~

``dom_src_o[d]`` (``req_src_e``) is the source of the accepted request that
last changed the target bit of ``d``, updated with ``target_o``. It resets
to REQ_FW. shp_regs uses it to fill PD_ERR.SRC and PD_ERR.DOMAIN for a deny
or a switch-ack timeout of a domain controller, which carry no source of
their own.

Budgets
-------

Power-up is counted from the setup cycle of the PD_REQ_CLR write (cycle 0,
PSEL 1 and PENABLE 0) to the first cycle PD_STAT reads NORMAL, for one
domain with nothing else pending and its parents NORMAL. The switch ack
times (enable rise to ack rise) and PWRGOOD_CNT are not counted. Figures
for shp_regs, shp_rst and shp_clkgen are those of their own sections. REF
is a slice on the 100 MHz reference with ``sys_clk`` at 450 MHz, 4.5 cycles
a period. PLL is a slice on its PLL at about the ``sys_clk`` rate. Each
step is counted at its worst phase of the source against ``sys_clk`` and
against the request.

Power-up
~~~~~~~~

The clocks run under reset while the power-good count runs and are gated
again before it ends, so every release of the power-up happens on a closed
gate. A synchronizer on the undivided slice clock may then release on any
edge, and the slice divider does not enter. The run and the stop take
about 6 cycles each on PLL and 17 each on REF, which PWRGOOD_CNT at its
reset value of 64 covers.

A cluster releases its fabric first and its core more than
RST_STAGE_CYCLES (8) cycles later, as the chain would (see the release of
a single domain). The steps of a cluster powered up alone:

.. list-table::
   :header-rows: 1

   * - Step
     - Clock
     - PLL
     - REF
   * - APB setup and access, request to the scheduler
     - sys_clk
     - 3
     - 3
   * - scheduler pipeline to ``target_o``, token with the target
     - sys_clk
     - 3
     - 3
   * - controller to TRICKLE, trickle enable high
     - sys_clk
     - 1
     - 1
   * - trickle ack synchronizer and step to MAIN
     - sys_clk
     - 3
     - 3
   * - main ack synchronizer, to its first cycle read as 1
     - sys_clk
     - 2
     - 2
   * - power-good count, clock run and stop, then isolation and reset
       hold off
     - sys_clk
     - PWRGOOD_CNT
     - PWRGOOD_CNT
   * - fabric release enable at the first ready sample
     - sys_clk
     - 1
     - 1
   * - fabric synchronizer, two edges on a closed gate
     - slice, undivided
     - 1 to 2
     - 4.5 to 9
   * - fabric read back into sys_clk
     - sys_clk
     - 1 to 2
     - 1 to 2
   * - extender to the core release enable
     - sys_clk
     - 7
     - 7
   * - core synchronizer, two edges on a closed gate
     - slice, undivided
     - 1 to 2
     - 4.5 to 9
   * - core read back into sys_clk, ``rst_released_i``
     - sys_clk
     - 1 to 2
     - 1 to 2
   * - RESTORE, only with a valid save
     - sys_clk
     - 2
     - 2
   * - step to NORMAL
     - sys_clk
     - 1
     - 1
   * - overhead by count, with a restore
     - 
     - 31
     - 45
   * - overhead by count, without a restore
     - 
     - 29
     - 43

The count adds the worst of every step. The fabric and core synchronizers
run on the same slice clock, a fixed number of ``sys_clk`` cycles apart, so
they do not both take their worst at the same phase, and the bench below
measures at most 41. A domain with one release stage leaves out the
extender, the second synchronizer and its read-back, and closes in at most
20 cycles on PLL and 27 on REF with a restore.

The overhead bench (``make test-unit-pdbench-sim``) runs the scheduler,
the domain controller and shp_rst around a slice model for CL3 alone, with
the switch acks 8 and 12 cycles after the enables. Each point is measured
at 12 source phases spread over two source periods. It reports the worst
phase of each point:

.. list-table::
   :header-rows: 1

   * - Cluster CL3, power-up overhead in cycles
     - div 1
     - div 2
     - div 3
     - div 7
     - div 64
   * - PLL, no save
     - 28
     - 28
     - 28
     - 28
     - 28
   * - PLL, restore
     - 30
     - 30
     - 30
     - 30
     - 30
   * - REF, no save
     - 38
     - 39
     - 39
     - 39
     - 39
   * - REF, restore
     - 41
     - 41
     - 41
     - 41
     - 41

Power-down
~~~~~~~~~~

Power-down is counted from the setup cycle of the PD_REQ_SET write to the
first cycle PD_STAT reads OFF, which is the cycle the trickle enable drops,
children already OFF. The device time is not counted. It is the Q-Channel
quiesce time (QREQn fall to QACCEPTn fall) and, for a cluster, the
P-Channel handshake from the PREQ rise to the QREQn fall.

The slice closes its gate from the device's QACCEPTn on its own undivided
clock, so only the gated flag has to come back into ``sys_clk``. It comes
straight from its synchronizer into shp_clkgen's domain register. The steps
of CL3 on REF divided by 2 with a retention save, at the worst phase:

.. list-table::
   :header-rows: 1

   * - Step
     - Clock
     - PLL
     - REF
   * - APB and scheduler, to ``target_o``
     - sys_clk
     - 6
     - 6
   * - controller to QUIESCE, P-Channel request, PSTATE and then PREQ from
       shp_lpi
     - sys_clk
     - 4
     - 4
   * - P-Channel handshake and the QREQn fall (device time)
     - 
     - P
     - P
   * - device quiesce time
     - 
     - Q
     - Q
   * - QACCEPTn through two flops, gate closed at the next falling edge,
       gated flag at the third edge
     - slice, undivided
     - 3 to 4
     - 14
   * - gated flag into ``sys_clk`` (two flops) and the ``clk_stopped_o``
       register
     - sys_clk
     - 3
     - 3
   * - CLK_STOP to ISO_EN, isolation on
     - sys_clk
     - 1
     - 1
   * - SAVE, the 2-cycle retention pulse (1 cycle without a save)
     - sys_clk
     - 2
     - 2
   * - POWEROFF, main enable off, then OFF with the trickle enable off
     - sys_clk
     - 1
     - 1
   * - overhead, budget 32
     - 
     - 21
     - 31

The slice step is counted from the first ``sys_clk`` edge that reads
QACCEPTn low. The device drives QACCEPTn from its divided clock, just after
a reference edge, so the gated flag follows three reference periods (13.5
cycles) later, which counts as 13 or 14 cycles by phase. Without a save the
overhead is one cycle less. A domain without a P-Channel counts to its
QREQn fall instead of the PREQ rise, which comes one cycle earlier.
``q_stopped_i`` arrives 2 to 3 cycles after QACCEPTn falls and overlaps the
clock stop.

The target matrix (``make test-top-sim``, tests ``tgt_ovh_*``) measures
both directions for CL3, CL3_MEM and MEMCTL on their own PLL, REF and the
RO, at dividers 1, 2, 3, 7 and 64, with and without retention, at one phase
per point. Its worst points:

.. list-table::
   :header-rows: 1

   * - Overhead in cycles
     - PLL
     - REF
     - RO
   * - power-up, CL3
     - 30
     - 40
     - 32
   * - power-up, CL3_MEM and MEMCTL
     - 20
     - 27
     - 22
   * - power-down, CL3
     - 21
     - 31
     - 24
   * - power-down, CL3_MEM and MEMCTL
     - 20
     - 31
     - 23

Ports
-----

shp_pd_ctl
~~~~~~~~~~

Parameters ``HasRetention`` (default 1): 0 removes the retention save and
restore of the domain. ``HasPChannel`` (default 0): 1 adds the P-Channel
step of a cluster. The top sets it for domains 0 to 7.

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
   * - ``trim_hold_i``
     - in
     - applied AVS trim of a rail of the domain below 0 (see Reset release
       on a trimmed rail)
   * - ``trim_fault_i``
     - in
     - one cycle, a trim step of a rail of the domain ended in a regulator
       timeout with the applied trim below 0 (see Trim fault)
   * - ``p_done_i``, ``p_denied_i``
     - in
     - shp_lpi P-Channel of the cluster, levels
   * - ``p_req_state_o``
     - out
     - ``pstate_e``, requested P-Channel state, to shp_lpi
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
   * - ``mode_busy_i``
     - in
     - shp_regs ``mode_busy_o``: the crossed mode-busy level of shp_aon_ctl,
       or the hold that follows an accepted entry write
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
   * - ``dom_src_o``
     - out
     - per domain, source of the last change of its target bit

Formal checks
-------------

The harness builds the scheduler with four domain controllers: a root
(level 0), two children of the root (level 1) and one domain on the first
child and the root (level 2). The rows are all on, root on, and all off
(SYSTEM_OFF). PWRGOOD_CNT is 3, and every other controller input (switch
acks, Q-Channel, clock and reset answers, requests, RUSH_LIMIT,
``hot_shutdown_i``, ``trim_hold_i`` and ``trim_fault_i``) is free. Every
property is also a concurrent assertion in the RTL.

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
   * - FAULT only with both switches open, isolation on, reset held and
       clocks stopped. The reset hold drops only after a cycle with the trim
       hold off. A trim fault in RESET with the reset held leaves for
       CLK_STOP at the next edge. An unwind never holds the reset in RESET
       and leaves it at the edge after ``rst_released_i`` reads 1, whatever
       the trim inputs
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
   * - reachability of NORMAL, OFF after NORMAL, FAULT, three domains
       ramping, a FAULT entered from POWEROFF and its trim report, and an
       unwind that leaves RESET under a trim hold
     - smtbmc cover
     - all reached within 20 steps

The request bound above covers the scheduler's answer only. The bound on a
domain reaching its target is proved in its own harness (Progress bound).

Low-power interfaces (shp_lpi)
==============================

shp_lpi holds one Q-Channel controller per power domain (24) and one
P-Channel controller per compute cluster (8, domains CL0 to CL7). Every
controller is a small state machine on sys_clk, reset by ``core_rst_n``.
The device side of each channel runs in the domain's own clock, so every
device input (``qacceptn_i``, ``qdeny_i``, ``qactive_i``, ``paccept_i``,
``pdeny_i`` and each ``pactive_i`` bit) passes a two-flop synchronizer
(``shp_sync_2ff``) before the state machine reads it. ``qreqn_o``,
``preq_o`` and ``pstate_o`` come straight from flops.

A cluster power-down first moves the cluster's P-Channel to PST_OFF, or to
PST_RET when the domain saves to retention, and then quiesces it through
its Q-Channel. A power-up moves the P-Channel back to PST_ON after the
reset release. shp_pd_ctl sequences both channels, and each controller
reports to it on its own ports.

.. list-table:: Ports towards the PRCM units
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``q_stop_req_i``, ``idle_req_i``, ``warm_quiesce_req_i``
     - in
     - 24 each
     - stop sources of each Q-Channel (shp_pd_ctl, shp_aon_ctl, shp_rst)
   * - ``force_i``
     - in
     - 24
     - hot shutdown or warm reset in progress (shp_pd_sched)
   * - ``rst_asserted_i``
     - in
     - 24
     - domain reset asserted (shp_rst)
   * - ``q_stopped_o``, ``q_running_o``
     - out
     - 24 each
     - Q-Channel in Q_STOPPED, in Q_RUN
   * - ``q_denied_o``
     - out
     - 24
     - one-cycle pulse in Q_DENIED
   * - ``idle_ack_o``, ``warm_quiesce_done_o``
     - out
     - 24, 1
     - IDLE and warm-reset quiesce reached
   * - ``p_req_state_i``
     - in
     - 8 x 4 (``pstate_e``)
     - state shp_pd_ctl wants for the cluster. A change starts a handshake
   * - ``p_done_o``
     - out
     - 8
     - the channel has settled in ``p_req_state_i`` (or was forced there)
   * - ``p_denied_o``
     - out
     - 8
     - a handshake to PST_OFF or PST_RET was denied, held until
       ``p_req_state_i`` changes. Never 1 for PST_ON
   * - ``wake_o``
     - out
     - 24
     - QACTIVE wake, ORed with PACTIVE wake for the clusters, through a
       register
   * - ``timeout_evt_o``, ``forced_evt_o``
     - out
     - 24 each
     - one-cycle pulses, LPI_ERR and LPI_FORCED. A cluster's Q-Channel and
       P-Channel events are ORed into its bit

Q-Channel
---------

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
~~~~~~~~~~~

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
     - ``rst_asserted_i`` 0, no stop wanted, ``qreqn_o`` 0
     - Q_REQUEST
   * - Q_STOPPED, forced
     - ``rst_asserted_i`` 0, no stop wanted, ``qreqn_o`` 1
     - Q_CONTINUE
   * - Q_EXIT
     - QACCEPTn high
     - Q_RUN

The forced flag of Q_STOPPED clears when the domain reset is seen
asserted, because the device then returns to its own Q_STOPPED with
QACCEPTn low. A forced stop that is withdrawn before any reset arrives
goes back to the wait it left (Q_REQUEST or Q_CONTINUE) with ``qreqn_o``
unchanged, so the controller never withdraws a request or a continue that
the device has not answered.

A stop that becomes wanted during Q_EXIT waits for the exit to finish in
Q_RUN and is then requested.

Latency
~~~~~~~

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
~~~~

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
~~~~~~~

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
  moves to Q_STOPPED and pulses ``forced_evt_o`` (LPI_FORCED). This also
  happens at once when the force arrives after an unforced wait has already
  expired. ``qreqn_o`` keeps its value: low from Q_REQUEST, and high from
  Q_CONTINUE, because the protocol does not allow QREQn to fall while QDENY
  is high.
- A timeout in Q_EXIT is reported and the controller keeps waiting.

QACTIVE wake and IDLE
~~~~~~~~~~~~~~~~~~~~~

The wake of a domain is the synchronized QACTIVE while the controller is
in Q_STOPPED and the domain reset is released. ``wake_o[d]`` is that
level one edge later, from a register in sys_clk, so it rises 3 edges
after QACTIVE rises at the pin (2 to 3 cycles), one edge after the state
machine enters Q_STOPPED with QACTIVE high, and falls one edge after
the state machine leaves Q_STOPPED or ``rst_asserted_i`` rises.
shp_aon_ctl takes it as a wake request through a ``ref_clk``
synchronizer, and the register keeps a glitch of the state decode away
from that synchronizer. The controller does not leave Q_STOPPED on
QACTIVE alone. It leaves only when every stop source has dropped.

``idle_ack_o[d]`` is ``idle_req_i[d]`` and Q_STOPPED. IDLE mode itself is
built in shp_aon_ctl.

Warm-reset quiesce
~~~~~~~~~~~~~~~~~~

``warm_quiesce_done_o`` is 1 when every domain with ``warm_quiesce_req_i``
set is in Q_STOPPED, forced or not. It is decoded from the state flops in
the same cycle, so it is 0 in the cycle a new domain is requested.

Reset behaviour
~~~~~~~~~~~~~~~

``core_rst_n`` puts every controller in Q_STOPPED with ``qreqn_o`` low
and clears its timer and flags. While ``rst_asserted_i[d]`` is 1 the
controller stays in Q_STOPPED and ignores the stop sources. After the
domain reset is released it moves to Q_EXIT only when no stop is wanted,
and reports Q_RUN once the device raises QACCEPTn.

Assertions
~~~~~~~~~~

Each controller checks, with the domain reset released:

- ``qreqn_o`` falls only from Q_RUN, or in the domain reset;
- ``qreqn_o`` rises only from Q_STOPPED (not forced) or Q_DENIED;
- Q_STOPPED is entered only on an accept, a forced timeout or a domain
  reset;
- Q_EXIT ends in Q_RUN only with QACCEPTn high;
- ``q_denied_o`` lasts exactly one cycle;
- at the pins, ``qreqn_o`` falls only while QACCEPTn is high and QDENY low
  (Q_RUN) and rises only while QACCEPTn equals QDENY (Q_STOPPED or
  Q_DENIED), Q_STOPPED is reported only with QACCEPTn low unless forced,
  and ``forced_evt_o`` follows a cycle with a force.

P-Channel
---------

Each cluster's P-Channel follows the AMBA Low Power Interface P-Channel
handshake. The controller keeps the state that the device last accepted
(PST_OFF after ``core_rst_n``) and starts a handshake whenever
``p_req_state_i`` differs from it.

.. list-table:: PSTATE encoding (``shp_pkg::pstate_e``)
   :header-rows: 1

   * - PSTATE
     - Name
     - Cluster state
   * - 0x8
     - PST_ON
     - powered and running
   * - 0x1
     - PST_RET
     - retention, for a power-down that saves to retention (SLEEP)
   * - 0x0
     - PST_OFF
     - off, and the state a device takes from reset

Any other PSTATE value is not used.

.. list-table:: PACTIVE bits
   :header-rows: 1

   * - Bit
     - Meaning when 1
   * - 3
     - the cluster has work and asks for PST_ON
   * - 0
     - the cluster holds state it must keep, and asks for at least PST_RET
   * - 2, 1
     - reserved, ignored

Controller states
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - ``preq_o``
     - Device inputs expected
   * - P_STABLE
     - 0
     - PACCEPT 0, PDENY 0
   * - P_REQUEST
     - 1
     - PACCEPT 0, PDENY 0, until the device answers
   * - P_COMPLETE
     - 0
     - PACCEPT 1, until the device drops it
   * - P_CONTINUE
     - 0
     - PDENY 1, until the device drops it

A change is pending when ``p_req_state_i`` differs from the accepted state
and is not blocked by an earlier deny (see below), or when it is forced.
A blocked PST_ON is pending in each cycle in which ``us_tick_i`` is 1.
"Forced" means ``force_i`` or ``warm_quiesce_req_i`` of the cluster is 1.

.. list-table:: Transitions (first matching row wins, synchronized inputs)
   :header-rows: 1

   * - From
     - Condition
     - To
   * - any
     - ``rst_asserted_i`` 1
     - P_STABLE, ``preq_o`` 0, PSTATE and accepted state PST_OFF
   * - P_STABLE
     - pending, PACCEPT and PDENY low, PSTATE differs from the target
     - P_STABLE, PSTATE set to the target
   * - P_STABLE
     - pending, PACCEPT and PDENY low, PSTATE equals the target
     - P_REQUEST, ``preq_o`` 1
   * - P_REQUEST
     - PACCEPT 1
     - P_COMPLETE, ``preq_o`` 0, accepted state set to PSTATE
   * - P_REQUEST
     - PDENY 1
     - P_CONTINUE, ``preq_o`` 0
   * - P_COMPLETE
     - PACCEPT 0
     - P_STABLE
   * - P_CONTINUE
     - PDENY 0
     - P_STABLE

PSTATE is therefore set one cycle before PREQ rises and changes only in
P_STABLE. After a deny it keeps the denied value until the next handshake,
which the protocol allows because the device reads PSTATE only while PREQ
is high.

``p_done_o`` is 1 in P_STABLE and P_COMPLETE when the accepted state
equals ``p_req_state_i``, and in a forced wait (below) whose PSTATE equals
``p_req_state_i``. It is combinational on ``p_req_state_i``, so it is 0 in
the cycle the request changes.

Deny
~~~~

An unforced deny sets a block flag for the denied state. The flag clears
when ``p_req_state_i`` asks for another state or a new handshake starts.

- PST_OFF or PST_RET. ``p_denied_o`` is 1 from P_CONTINUE on, for as
  long as ``p_req_state_i`` still asks for that state, and no new
  handshake is started for it. shp_pd_ctl handles it as a Q-Channel
  deny: it moves ``p_req_state_i`` back to PST_ON (which clears
  ``p_denied_o`` and gives ``p_done_o`` once the deny handshake has
  ended), backs off and asks again.
- PST_ON. The controller asks again by itself, because shp_pd_ctl has no
  other state to ask for, and ``p_denied_o`` stays 0. It returns to
  P_STABLE when PDENY drops and raises PREQ, with PSTATE still PST_ON,
  at the edge after the first ``us_tick_i`` pulse that it sees in
  P_STABLE. This repeats for as long as the device denies. ``p_done_o``
  stays 0 until the device accepts, so a power-down requested in the
  meantime waits for it.

The PST_ON rule covers every handshake to PST_ON: the end of a
power-up, the SLEEP and OFF exits and the warm reset of a cluster that
stays NORMAL. Counting the first sys_clk edge that samples PDENY low as
edge 1, the controller is in P_STABLE after edge 3, and PREQ rises again
at edge 4 at the earliest and at edge N + 4 at the latest, where N is
the number of sys_clk cycles in one microsecond (450 at 450 MHz). The
latest case is a tick that falls just before P_STABLE, with the next one
a microsecond and one cycle of synchronizer jitter later (Always-on
control, Microsecond tick). At the pins PREQ therefore rises again at
most 1 µs plus 4 sys_clk cycles after PDENY falls.

A forced deny is retried at once through P_STABLE and does not set
``p_denied_o``.

Timeout and forcing
~~~~~~~~~~~~~~~~~~~

The timer is the Q-Channel timer (LPI_TIMEOUT, ``us_tick_i``). It runs
while the controller is out of P_STABLE, while a change is pending and
while a denied PST_ON waits for its tick, so the forced retries and the
PST_ON retries after a deny share one timer.

- On expiry ``timeout_evt_o[c]`` pulses once for that wait. An unforced
  handshake keeps waiting with PREQ as it is, and a denied PST_ON keeps
  being retried. A device that denies PST_ON for LPI_TIMEOUT
  microseconds therefore gives one LPI_ERR pulse.
- A forced handshake whose timer has expired, in P_REQUEST, P_COMPLETE or
  P_CONTINUE, is marked forced and pulses ``forced_evt_o[c]``. The pins do
  not move: PREQ stays high in P_REQUEST, because the protocol does not
  let it fall before an answer. ``p_done_o`` then reports the target as
  reached. The handshake finishes normally if the device answers later.
- The forced mark clears when the force is withdrawn or the handshake ends.
  Only the domain reset or a late answer ends a forced P_REQUEST.

PACTIVE wake
~~~~~~~~~~~~

``wake_o[c]`` includes the P-Channel wake: the controller is in P_STABLE
with an accepted state other than PST_ON, the cluster reset is released,
and the synchronized PACTIVE has bit 3 set, or bit 0 set while the
accepted state is PST_OFF. It passes the same register as the QACTIVE
wake, so ``wake_o[c]`` follows it one edge later (3 edges after PACTIVE
rises at the pin). The controller does not start a handshake on PACTIVE
alone.

Reset behaviour
~~~~~~~~~~~~~~~

While ``rst_asserted_i[c]`` is 1, ``preq_o`` is 0 and PSTATE is PST_OFF,
so the device leaves its reset in PST_OFF, and a handshake in progress is
abandoned. After the release the controller starts from PST_OFF and
follows ``p_req_state_i``. shp_pd_ctl asks for PST_ON after the reset
release of a power-up, so a warm reset of a cluster that stays NORMAL
also ends with a handshake back to PST_ON.

``rst_asserted_i`` is the inverse of the ``rst_released_i`` that ends the
domain controller's RESET state, so both see the release at the same edge.
After a power-down to PST_RET the request still names PST_RET at that edge,
and PSTATE moves to PST_RET for one cycle. The request changes to PST_ON at
the same edge, so PSTATE moves to PST_ON in the next cycle and PREQ rises
only for PST_ON. The device does not read PSTATE while PREQ is low, so the
extra move is not a handshake.

Latency
~~~~~~~

- ``preq_o`` rises 2 edges after ``p_req_state_i`` changes (1 when PSTATE
  already holds the target, as in a forced retry). A denied PST_ON is
  asked again as Deny states.
- A device answer changes the state 2 to 3 edges after the pin moves, as
  for the Q-Channel.

Assertions
~~~~~~~~~~

Each controller checks, with ``core_rst_n`` released:

- ``preq_o`` is 1 exactly in P_REQUEST, rises only from P_STABLE with
  PACCEPT and PDENY low (synchronized and at the pins), with PSTATE
  unchanged in that cycle;
- ``preq_o`` falls only after PACCEPT or PDENY, or in the cluster reset;
- PSTATE changes only in P_STABLE with PREQ, PACCEPT and PDENY low, or in
  the cluster reset, and always holds one of the three encodings;
- P_REQUEST asks for a state other than the accepted one, and P_COMPLETE
  holds the accepted state;
- in P_STABLE with PST_ON requested and not accepted, PSTATE at PST_ON
  and PACCEPT and PDENY low, a ``us_tick_i`` pulse raises ``preq_o`` at
  the next edge;
- ``p_denied_o`` is never 1 with PSTATE at PST_ON, and the timer runs
  whenever PST_ON is requested and not accepted;
- ``forced_evt_o`` follows a cycle with a force.

Formal checks
-------------

The harness in ``formal/lpi`` builds four Q-Channel controllers and two
P-Channel controllers, each with a device model that follows the protocol
and answers after any number of cycles: a Q device accepts or denies a
request and completes an exit or a continue, a P device accepts (taking
PSTATE as its state) or denies and then drops its answer. Every controller
input is free, with two assumptions: ``p_req_state_i`` holds one of the
three encodings, and a domain reset lasts at least 3 cycles, longer than
the input synchronizer. A device is in reset while its domain reset is
asserted. Each property is also a concurrent assertion in the RTL, and
the check of ``p_done_o`` against the device state runs in the unit
testbench.

.. list-table::
   :header-rows: 1

   * - Property
     - Engine
     - Result
   * - QREQn falls only in Q_RUN (QACCEPTn 1, QDENY 0) or in the domain
       reset, a forced stop included
     - PDR
     - proved, unbounded
   * - QREQn rises only in Q_STOPPED or Q_DENIED (QACCEPTn equal to QDENY)
     - PDR
     - proved, unbounded
   * - Q_STOPPED is reported only with QACCEPTn low, or forced, or in the
       domain reset
     - PDR
     - proved, unbounded
   * - a forced Q or P handshake only after a cycle with ``force_i`` or
       ``warm_quiesce_req_i``
     - PDR
     - proved, unbounded
   * - PREQ rises only with PACCEPT and PDENY low, and falls only after
       PACCEPT or PDENY or in the cluster reset
     - PDR
     - proved, unbounded
   * - PSTATE changes only with PREQ, PACCEPT and PDENY low (before and
       after) or in the cluster reset, and holds a cluster state
     - PDR
     - proved, unbounded
   * - ``p_done_o`` only when the device is in ``p_req_state_i``, unless
       forced or in the cluster reset
     - PDR
     - proved, unbounded
   * - with PST_ON requested and the device in another state, PREQ rises
       at the edge after a ``us_tick_i`` that finds PSTATE at PST_ON and
       PREQ, PACCEPT and PDENY low for the 3 cycles before, a denied
       PST_ON included
     - PDR
     - proved, unbounded
   * - ``p_denied_o`` never 1 with PSTATE at PST_ON, and the timer runs
       while PST_ON is requested and the device is in another state
     - PDR
     - proved, unbounded
   * - reachability of a forced Q stop, an accepted Q stop, a Q deny, a P
       accept to PST_ON, a forced P handshake, a P deny, a retry of a
       denied PST_ON, PST_ON reached after a deny and a timeout during
       the retries
     - smtbmc cover
     - all reached within 16 steps

Progress bound
~~~~~~~~~~~~~~

The harness in ``formal/progress`` builds the scheduler and four domain
controllers as in the power proofs (same tree, rows and PWRGOOD_CNT of 3),
each domain with its own Q-Channel controller. Every model answers within
4 cycles: the trickle and main acks follow their enables, the clock model
reports gated or running after ``clk_stop_req_o`` changes, the reset model
reports the release after ``soft_rst_hold_o`` drops, and the Q device
follows QREQn with QACCEPTn and never denies. A model may answer earlier.
The microsecond tick is held low, so no switch or LPI timeout can fire.
Requests on both ports are free but held until answered, hot shutdown is
free and RUSH_LIMIT is free from 1 to 4. One of the four domains is a
cluster, with its P-Channel controller and a P-Channel device that answers
within 4 cycles and never denies, so the power-down of that domain takes the
P-Channel step.

We state the bound on the cycles after the last change of the target
vector: 182 cycles later every domain is NORMAL if its target bit is 1 and
OFF if it is 0. The figure is the sum of the five proof windows below, the
second of which holds the cluster's power-down with its P-Channel step. The
windows also close at 164 cycles, and random simulation of the same harness
waits at most 88 cycles. A traced case of 105 cycles is a request for the
root, one child and the grandchild while the root is still finishing a
power-down, with RUSH_LIMIT 1: the child and the grandchild take the token
first (about 20 cycles each), the root ramps last, and the child and then
the grandchild wait in WTGOOD for their parent to reach NORMAL.

Two smaller properties bound the pieces of a wait. A domain holds its
rush token for at most 24 consecutive cycles, so every ramp ahead of a
waiting domain ends (bounded model checking finds holds of 18 cycles and
none of 21 within 40 steps). And while the target is held and
some domain is off its target, some domain controller changes state within
16 cycles. Bounded model checking finds windows of 10 cycles (a domain in
NORMAL that waits for its Q-Channel to leave Q_STOPPED before it can go
down).

.. list-table::
   :header-rows: 1

   * - Property
     - Engine
     - Result
   * - facts of every reachable state (no fault, deny or forced state,
       outputs matching states, parent edges kept, strict arrival order)
     - PDR
     - proved, unbounded
   * - every domain at its target 182 cycles after the last target change
     - bmc3, five windows from the facts (depths 34, 62, 24, 24, 48)
     - proved, unbounded together with the facts
   * - a rush token held for at most 24 consecutive cycles, every domain
     - bmc3, one window from the facts (depth 26)
     - proved, unbounded together with the facts
   * - a state change within 16 cycles while some domain is off its target
     - bmc3
     - holds to depth 45 (bounded); run by hand only, not by make formal
   * - reachability of every domain NORMAL and of a 10-cycle quiet window
     - smtbmc cover
     - both reached, in 31 and 42 steps

Resets (shp_rst)
================

shp_rst takes the reset sources, keeps the reset cause, makes the three
internal resets of the PRCM and drives the 32 functional resets of the
chip. The source logic, the cause log and the core reset sequence run on
ref_clk. The per-domain release control, the staged release chain and the
warm-reset sequence run on sys_clk under ``core_rst_n``. Each of the 32
outputs ``rst_no[r]`` leaves through its own ``shp_rst_sync_en`` (two
flops) on the undivided clock of slice ``RST_CLOCK[r]`` (``slice_clk_i``,
the mux output ahead of the divider and the gate). It asserts
asynchronously. It releases at the second edge of that clock at the
earliest, and only at an edge where ``rst_safe_i`` of the slice is 1, which
is never an edge that also raises the divided clock. The domain therefore
sees a clean synchronous release ahead of its next divided edge, the
release costs a few source periods whatever the divider, and it also
completes while the slice's gate is closed. A reset releases only while the
slice's source runs.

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
     - asynchronous, resets all but ``aon_por_n`` logic. Caught for the
       cause log as watchdog, but under ``aon_por_n``
   * - watchdog
     - ``wdog_req_i`` pulse or rising level
     - warm, cold when RST_CFG sets ``wdog_cold_i``
     - caught asynchronously (``shp_pulse_catch``), then a two-flop
       synchronizer on ref_clk, rising edge
   * - debug
     - ``dbg_req_i`` pulse or rising level
     - warm, cold when RST_CFG sets ``dbg_cold_i``
     - as watchdog
   * - software
     - ``sw_rst_req_valid_i`` rising with ``sw_rst_req_i`` COLD or WARM
     - as written to RST_REQ
     - ref_clk, one request per rising edge of the valid
   * - thermal
     - ``therm_rst_i`` pulse (sys_clk)
     - cause only
     - pulse synchronizer into ref_clk
   * - thermal boot
     - ``therm_boot_req_i`` pulse (ref_clk)
     - cold
     - ref_clk, one request per pulse

A pulse on ``brownout_i``, ``wdog_req_i`` or ``dbg_req_i`` of any width
sets a catch flop asynchronously, so it is taken however short it is. The
flop is cleared in ref_clk one cycle after its synchronized copy reads 1,
and not while the pin is still high, so a level that stays high counts
once. A second pulse that arrives within about four ref_clk cycles of the
first is merged into it. The brownout catch is reset by ``aon_por_n``
only, the other two by ``aon_rst_n``. ``therm_rst_i`` asserts no reset: the hot shutdown itself is run by
shp_pd_sched. ``therm_boot_req_i`` is the cold boot that shp_aon_ctl asks
for once a hot shutdown has cooled and a wake has arrived. A software
request with ``sw_rst_req_i`` = NONE is ignored.

Reset cause
-----------

``rst_cause_o`` (RST_CAUSE) sits on ref_clk under ``aon_por_n`` only, so it
survives every reset but POR. POR sets it to POR. Every accepted request
writes its source, and a thermal boot request writes thermal. When several
arrive in the same ref_clk cycle the highest wins, in this order: POR,
brownout, thermal, watchdog, debug, software. A request that is merged
into a reset already running (see "Requests that meet") does not change
the cause.

Every brownout that asserts ``aon_rst_n`` is logged, however short. Outside
a POR the cause reads brownout from the third ref_clk edge after
``brownout_i`` rises, which is at most one edge after ``aon_rst_n``
releases and long before the core release. A brownout that overlaps a POR
belongs to that POR and leaves the cause at POR, unless ``brownout_i`` is
still high when ``aon_por_n`` releases. It then holds ``aon_rst_n`` on its
own and is logged as brownout.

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
  below. A domain is ready when ``soft_rst_hold_i[d]`` is 0 and either
  ``powering_up_i[d]`` or ``clk_running_i[d]`` is 1. A domain that powers up
  is released with its clocks gated, because shp_pd_ctl gates them again
  after their run under reset and the synchronizers run on the undivided
  clock. A domain in a warm reset waits for its clocks. No path sets the
  enable of a domain that is not ready.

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
extender. The enable of every reset in the domain's lowest stage is set at
the first sys_clk edge at which the domain is ready. From the edge at which
shp_pd_ctl drops ``soft_rst_hold_o`` the path is:

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - enable set at the first ready sample
     - 1 sys_clk
   * - output synchronizer on the undivided slice clock
     - 1 to 2 periods of that clock on a closed gate, 1 to 3 on a running
       divided clock (the last edge waits for ``rst_safe_i``)
   * - synchronizer back into sys_clk
     - 1 to 2 sys_clk
   * - ``rst_released_o`` decode
     - 0

A power-up releases on a closed gate, which takes at most 3 sys_clk cycles
plus two periods of the slice's source, whatever its divider: about 5
cycles with the slice on a PLL at the sys_clk rate, and at most 12 cycles
with the slice on the 100 MHz reference and sys_clk at 450 MHz.

One sample is enough because the long hold already happened: the domain's
reset was asserted through POWEROFF, the switch ramp and the whole
PWRGOOD_CNT count, and its clocks ran under reset during the count. The
staged extender of the chain, RST_STAGE_CYCLES, spreads many domains apart
and is not needed for one.

A cluster has resets in two stages, its fabric (stage 2) and its core, a
bus master (stage 3). Alone it releases the fabric first. Both leave on the
closed gate of the same slice, so neither waits for a divided edge. A
counter starts
when the fabric reads released in sys_clk, and the core's enable is set
when it reaches RST_STAGE_CYCLES - 2 (at once for a value of 2 or less).
The fabric left its synchronizer more than one cycle before it reads
released, and the core needs one more cycle and at least one slice edge to
leave its own, so the core leaves more than RST_STAGE_CYCLES sys_clk cycles
after the fabric, as it would in the chain. ``rst_released_o`` of the
cluster rises with the core. The whole release takes at most about 30
cycles on the reference (see Budgets).

Staged release chain
--------------------

The chain runs the stages 0 to 4 in order. It starts in two cases:

- group power-up: ``powering_up_i`` of NOC rises. Every domain depends on
  NOC, so this happens only when the whole chip comes up (boot, cold reset,
  OFF exit, the cold boot after a hot shutdown), and every domain is
  expected to come up with it;
- warm reset, at its release step.

RST_STAGE_CYCLES lives on ``ref_clk``. shp_rst carries it into ``sys_clk``
through a two-flop synchronizer and takes a new value once two samples
agree, so a write reaches the chain 3 to 4 ``sys_clk`` cycles after it lands
in the always-on window. At the start the chain takes that value and its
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
its parents is in FAULT (the domain is held off). In a group power-up a
member is also skipped when it is not powering up and its target
(``target_i``, from shp_pd_sched) is off, so a domain turned off during the
group power-up does not stall it. For a warm-reset chain a member is also
skipped when it is not powering up and has left NORMAL (a power-down
started). A member in OFF that is not skipped is waited for, because in a
group power-up it is waiting for its rush token. Resets of a member that
the chain skipped are released later by the domain's own extender.

The wait has a timeout. A counter runs in the wait step while no domain
holds a rush token (``ramping_i``, the ``token_hold_o`` of the domain
controllers) and clears in every other cycle. While a token is held some
domain is ramping, and a member may be waiting for that ramp or for the
token it frees. When the counter reaches 16,383 (about 36 us at 450 MHz)
with a member still not ready:

- ``chain_err_evt_o`` pulses for one cycle with ``chain_err_dom_o`` the
  lowest index among the members still waited for (shp_regs sets
  PD_ERR.CHAIN with DOMAIN and raises the power error interrupt);
- those members leave the chain, and the chain goes on with the stage;
- a member that becomes ready later is released by its own extender.

The settle step, which waits for the released resets of the stage to read
released, has the same timeout with the same counter. A reset whose slice
clock has stopped never reports its release. When the counter expires in
the settle step, ``chain_err_evt_o`` pulses with the domain of the lowest
reset still unsettled, the chain goes on to the extender, and that reset
leaves its synchronizer once its clock runs again.

Stage membership comes from the reset table: stage 0 NOC, stage 1 the
memories, MEMCTL, L2, BOOTROM and PERIPH, stage 2 the cluster fabrics,
stage 3 HOST, DMA and the cluster cores, stage 4 the MGMT CPU.

A ready member is released only at its stage, and a domain only becomes
ready in RESET after its parents are NORMAL, so a parent's reset is always
released first. In a warm-reset chain a member is ready only once its
clocks run, which covers a warm reset that arrives while the system is in
IDLE: shp_aon_ctl returns the mode to ACTIVE on ``warm_rst_o`` and the
chain waits for the clocks to come back.

With the stage count at its reset value of 8 and every clock on a PLL at
the sys_clk rate, a stage with all members ready takes 1 (wait) + 1
(release) + 4 to 6 (settle) + 8 cycles.

Cold reset
----------

A cold reset other than POR and brownout (software cold, a watchdog or
debug request configured cold, or a thermal boot request) runs on
ref_clk:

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
   * - nothing
     - thermal boot
     - cold reset, cause thermal
   * - nothing
     - thermal boot and a watchdog, debug or software request
     - cold reset, cause thermal

Reset of one domain alone
-------------------------

- ``aon_por_no``: only the cause log and the POR-only values in shp_aon_ctl.
  It never asserts alone, because POR asserts all three.
- ``aon_rst_no`` (brownout): the source logic, the cold sequence and,
  through the core hold, ``core_rst_no`` and every domain reset. The cause
  log is not reset, and it reads brownout.
- ``core_rst_no`` (cold reset): the per-domain release enables clear, so
  every output reset asserts. The warm sequence and the chain return to
  idle and sys_clk inputs are ignored until release. Nothing on ref_clk is
  affected.
- A slice source that stops: its resets can still assert, and their
  release waits for the source. A closed gate does not hold a release.
- ``rst_no[r]`` itself resets nothing in the PRCM.

Ports
-----

The ports below are those the other units see. The reset sources, the
internal resets and ``rst_no`` are described above.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Clock
     - Meaning
   * - ``slice_clk_i``
     - in
     - 
     - per slice, the undivided clock ahead of the divider and the gate
       (shp_clkgen)
   * - ``rst_safe_i``
     - in
     - ``slice_clk_i``
     - per slice, 1 when the next edge of the undivided clock does not raise
       the divided clock (always 1 at a divider of 1)
   * - ``therm_boot_req_i``
     - in
     - ref_clk
     - one-cycle pulse, cold reset with cause thermal (shp_aon_ctl)
   * - ``target_i``
     - in
     - sys_clk
     - target vector of shp_pd_sched
   * - ``soft_rst_hold_i``, ``powering_up_i``, ``ramping_i``, ``pd_state_i``
     - in
     - sys_clk
     - from the domain controllers (``ramping_i`` is ``token_hold_o``)
   * - ``clk_running_i``
     - in
     - sys_clk
     - shp_clkgen, every clock of the domain running
   * - ``chain_err_evt_o``, ``chain_err_dom_o``
     - out
     - sys_clk
     - one-cycle pulse and domain index of a release chain timeout

Assertions
----------

- No release enable is 1 in the cycle after its domain held soft reset, and
  an enable rises only when its domain was ready.
- An output synchronizer releases only at an edge where its ``rst_safe_i``
  was 1.
- The warm assert step never changes the enable of a cold-only reset.
- The chain stage only increases while the chain runs, and MGMT, when it is
  a chain member, is released only at the last stage.
- ``warm_quiesce_req_o`` is 0 outside a warm reset.
- The core hold drops only with ``boot_release_i`` and
  ``ro_div_reloaded_i`` at 1, and stays set through the cold hold.
- ``cold_rst_o`` rises only on a cold request taken while the core runs,
  and no warm request is pending while it is high.

Clock generator (shp_clkgen)
============================

shp_clkgen makes the 40 generated clocks from six sources: the ring
oscillator after its pre-divider (RO), the reference (REF) and PLL0 to PLL3.
Each generated clock has its own slice, built from three stages in a row:

- a glitch-free mux over the six sources,
- an integer divider from 1 to 64,
- a clock gate for the clock-stop handshake, the thermal throttle and, on
  the 16 COMPUTE slices, droop stretching.

The mux output is called the slice's undivided clock. The divider, the gate
and every handshake of the gate run on it. The choice of source and divider
is made by a small sequencer per slice, and the source-side halves of the mux
run on their own source clocks. The sequencers of 39 slices run on
``sys_clk``. SYS itself drives ``sys_clk``, so its sequencer runs on a clock
of its own that does not depend on SYS's source (see `SYS sequencing`_).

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
   * - ``droop_i``, ``droop_cfg_i``, ``stretch_o``
     - async, ``sys_clk``, ``sys_clk``
     - droop stretching of the COMPUTE slices (see `Droop stretching`_)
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
   * - ``slice_clk_o``
     - clocks
     - per slice, the mux output before the divider and the gate
   * - ``rst_safe_o``
     - ``slice_clk_o[c]``
     - per slice, 1 when the next edge of ``slice_clk_o[c]`` is no rising edge
       of the divided clock (see Reset-release enable)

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
   * - divider, gate enable, stop and throttle synchronizers, droop catcher
       and stretch state
     - the slice's undivided clock
     - ``aon_rst_ni`` through the slice's own ``shp_rst_sync``
   * - dead-source timers
     - ``ref_clk_i``, and ``ro_div_clk_o`` for the REF leg
     - ``aon_rst_ni`` through ``shp_rst_sync``
   * - sequencer of slices 1 to 39 and the switch hold of slices 1 to 16,
       per-slice source and divider settings, the target of SYS
     - ``sys_clk_i``
     - ``aon_rst_ni`` through ``shp_rst_sync`` in ``sys_clk_i``
   * - SYS sequencer clock control and its reference watch
     - ``ro_div_clk_o``
     - ``aon_rst_ni`` through ``shp_rst_sync`` in ``ro_div_clk_o``
   * - sequencer of SYS and its stopped-source watches
     - SYS sequencer clock (``ref_clk_i``, or ``ro_div_clk_o`` while the
       reference is lost)
     - ``aon_rst_ni`` through ``shp_rst_sync`` in that clock
   * - ``slice_stat_o``, ``mon_mask_o``, ``clk_stopped_o``,
       ``clk_running_o``
     - ``sys_clk_i``
     - ``core_rst_ni``

The sequencer keeps its state through a cold reset because a live mux must
never be reset. While a sequencer itself is in reset, the RO leg is
requested directly from its reset, because the sequencers of slices 1 to 39
run on the clock that SYS's request starts. A reset of ``sys_clk`` alone
(``core_rst_ni``) clears only the
status outputs, which show the true state again two cycles after release.
A warm reset does not reach shp_clkgen.

RO pre-divider
--------------

The pre-divider is the only logic on ``ro_clk_i``. It is a 6-bit counter,
and ``ro_div_clk_o`` comes straight from its output flop, with no gate on
the way. The output is the RO source of every slice and of the RO meter.
The running divider is always 4 to 64, so the output never runs faster
than RO/4, the rate at which it is timed.

- ``aon_rst_ni`` sets the divider to 32 (RO_DIV_BOOT).
- ``ro_div_i`` (``ref_clk``, 4 to 64) is synchronized into ``ro_clk_i``. A new
  value is taken only at the reload point, the last RO cycle of an output
  period, and only when the synchronized value has been the same for two RO
  cycles. Values below 4 and above 64 are ignored, and the running divider
  stays. The check and the values the reload derives (last count, fall
  point) are registered, one stage each, so a value is ready for a reload
  two RO cycles after it passed the check, and the reload itself only
  selects between registers. A new divider is therefore taken at the first
  reload at least 5 RO cycles after its last bit has reached the
  synchronizer, which is within the old divider plus 5 RO cycles.
- ``ro_div_reloaded_o`` (``ref_clk`` level) is 1 while the running divider,
  synchronized back into ``ref_clk``, equals ``ro_div_i``. It is 0 while
  ``aon_rst_ni`` is asserted and until the running divider has been read
  back after the release. After a change of ``ro_div_i`` it falls at the
  next ``ref_clk`` edge, and it rises at the fourth ``ref_clk`` edge after
  the new divider is taken (the fifth if a synchronizer flop resolves
  late).

The bits of a new ``ro_div_i`` reach the synchronizer at different times.
The constraints bound that bus below one RO period at 1.5 GHz, with room
left for clock skew and for a first stage that resolves one cycle late,
so at most one RO sample holds a mix of old and new bits and the
agreement of two samples never takes it. Bits that arrive further apart
can agree for two samples on a value that ``ro_div_i`` never held (36 or
38 in a change from 32 to 6). Such a value is checked like any other.
Below 4 or above 64 it is ignored. From 4 to 64 it is a legal divider and
runs for whole output periods until the new value is taken, while
``ro_div_reloaded_o`` stays 0. Bits less than 4 RO periods apart give at
most one such period, and the new divider is then taken within the longer
of the old and the mixed divider plus 5 RO cycles. We accept this because
every divider from 4 to 64 meets the timing of the output, and the next
agreed value replaces it.

The duty cycle follows the slice divider below, so every high and low
phase of ``ro_div_clk_o`` lasts at least 2 RO periods.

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
flops in the source clock, a copy of the synchronizer output on the falling
edge of the source, and a clock gate (``shp_clk_gate`` inside
``shp_clk_mux_gate``) whose enable is the AND of the two. The enable
therefore rises only just after a falling edge, and in a normal drop it
falls just after a rising edge, while the latch is closed. A clear (see
`Leaving a dead source`_) drops it at once. The source clock into
the gate is forced low while the leg's source reset is asserted, so that the
latch takes the reset enable even on a source that never toggles. Each leg
reports two flags, both synchronized into the sequencer's clock:

- *up*: the synchronizer output is 1.
- *on*: up, or the falling-edge copy still holds a 1.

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
every case the target leg must read off or be cleared. On a COMPUTE slice
the target first waits in the switch hold until the divider has stopped
removing edges (see `Switch window`_).

- With no switch in flight, it is requested once no dropped leg is still
  on and the requested leg is up or its source reads stopped.
- During a switch whose new leg is up, or whose new leg has not come up
  but whose source has not yet read stopped, it waits for the switch to
  end. A live source therefore always comes up and is then dropped through
  its synchronizer like any other.
- During a switch whose new leg has not come up although no other leg is
  on for the first timeout of the timer below, the source reads stopped.
  The new target is then requested at once, the switch is abandoned and the
  old leg is cleared in the same cycle, because its synchronizer may hold a
  request that has not yet reached its output.

A leg that has been dropped is not requested again until it reads off,
because a request that falls and rises again within two source edges can
leave a hole in the synchronizer. A switch to a source that never starts
leaves the output low until the target changes, normally by a failover,
and is abandoned no earlier than the first timeout after the old leg went
off. The clock generator testbench sends HOST from REF to the running PLL3
and back after 0 to 39 ``sys_clk`` cycles, and checks that the PLL3 leg
is never cleared.

Leaving a dead source
---------------------

A leg whose request has dropped but which still reads on is a lingering
leg. While a leg lingers the sequencer runs a timer, which restarts
whenever another leg starts to linger. With no leg lingering, the same timer
runs for a requested leg that has not come up. Every legal source drains or
raises its synchronizer well inside the first timeout, so a leg still
lingering or still down at that timeout has a stopped source.

- **Clear.** At the first timeout, and only then, the sequencer clears the
  leg. A loss flag (``src_fail_i``, or for SYS a source that reads stopped,
  see `SYS sequencing`_) clears no leg, because the monitors also flag a
  source that still toggles out of range. The clear resets the leg's
  synchronizer asynchronously, which is safe because the source has
  stopped, and the leg reads down at once. The gate's enable falls with it. The latch
  takes the cleared enable only while the source is low, so a pulse that
  has started is never cut, and a source that has stopped low has its gate
  closed at once and passes no pulse if it resumes. The falling-edge copy
  keeps the leg on until the next falling edge, or until the kill.
- **Kill.** At the second timeout the sequencer kills the leg: the source
  clock into the gate is forced low. This ends a high phase that has lasted
  at least the difference of the two timeouts, and then the latch takes the
  cleared enable. On a source stopped low the gate is already closed, so a
  source that resumes just before the kill has no pulse to cut. A killed leg
  no longer blocks the other legs.
- **Release.** Clear and kill drop when the leg reads down and either it is
  not requested and reads off (the source came back and its latch has
  dropped), or it is requested again while every other leg is off or
  killed.

The clock generator testbench stops PLL3 low under HOST, switches HOST to
REF and resumes PLL3 at nine phases that put its first rising edge up to
2.25 ns before the kill. It checks that no high phase shorter than half the
PLL3 period appears on the undivided or the generated clock.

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
   * - REF of SYS, and REF of the SYS sequencer clock
     - ``ro_div_clk_o``
     - 64 cycles
     - 128 cycles

The timer start crosses into the timer clock through two flops and the
result returns through two flops of the sequencer's clock, so each timeout is
longer than shown by up to 3 timer cycles and 3 sequencer cycles. The
shorter REF timeouts of SYS still exceed three reference periods at the
fastest pre-divided RO (64 cycles are 171 ns at RO/4 of 1.5 GHz).

The REF leg is timed on the pre-divided RO because a timer on REF stops with
REF. 256 pre-divided RO cycles are at least 683 ns (RO at 1.5 GHz, divider
4), more than three REF periods plus the synchronizers, and 8.2 µs with the
1 GHz RO at the boot divider of 32. When more than one leg lingers, the REF
timer is used only if REF is the only lingering leg.

SYS sequencing
--------------

The sequencer of every other slice runs on ``sys_clk``, which is SYS looped
back. If the source under SYS stopped and SYS's own sequencer ran on
``sys_clk``, nothing could move SYS again before an ``aon_rst_ni`` reset. We
therefore run SYS's sequencer, its timer results and its stopped-source
watches on a separate sequencer clock, so that any single loss of a PLL, the
reference or the RO leaves SYS on a live source.

**Sequencer clock.** A two-leg glitch-free mux (``shp_clk_seq_clock``, built
from the same mux, sequencer and timers as a slice) selects ``ref_clk_i`` or
``ro_div_clk_o``. It starts on the reference, and its control runs on
``ro_div_clk_o``. A watch in that clock reads the reference lost when it
does not answer within 64 pre-divided RO cycles. The control then moves the
sequencer clock to the pre-divided RO and leaves the reference leg as a slice
leaves a dead source, with the REF timeouts of 64 and 128 RO cycles. When
the reference answers again, the sequencer clock returns to it through a
normal switch. A loss of the RO does not touch the sequencer clock.

**Target.** The target of SYS is chosen on ``sys_clk`` by the priority table
above. It crosses into the sequencer clock as one word (source, divider,
failover divider and a bit that flips on every CLK_CFG write of SYS) through
a four-phase handshake. A new word is sent whenever the target differs from
the last word sent, so a loss seen by the monitors (``src_fail_i``,
``gen_fail_i``) fails SYS over like any other clock while ``sys_clk`` runs.

**Stopped-source watch.** For each source that SYS may select (RO, REF and
PLL3) a watch on the sequencer clock sends a probe through two flops of that
source and back. A source that has not echoed the probe within 32 sequencer
cycles reads stopped. Unlike a sampled toggle of the source, the probe
cannot alias with the ratio of the two frequencies. The slowest legal source
echoes within 3 of its periods and 3 sequencer cycles, 222 ns on the
reference.

**Local failover.** When the source of the received target reads stopped,
SYS fails over without ``sys_clk``: to RO, or to REF when the RO reads
stopped, with the failover divider. The stopped leg is cleared at once and
killed at the second timeout. The failover holds until the next word
arrives, that is a CLK_CFG write of SYS (also with the same value), a park
change, a cold reset or a change of the monitors' flags that moves the
target. A word whose source still reads stopped fails over again.

**Status.** The status of SYS returns to ``sys_clk`` through two flops and is
taken only when it reads the same on two cycles. ``busy`` is also 1 while a
word is in flight or has not yet been applied, ``failover`` is also 1 during
a local failover, and ``parked`` is 0 then. While ``sys_clk`` is stopped the
status holds its last value, and it shows the new state within 8 ``sys_clk``
cycles after ``sys_clk`` runs again.

The bounds below run from the stop of the source to the first rising edge of
SYS on the live source. T_ref is the reference period and T_ro the period of
``ro_div_clk_o``. The first pulses come undivided, and the failover divider
is taken within 4 undivided cycles.

.. list-table::
   :header-rows: 1

   * - loss
     - SYS resumes on
     - bound
     - bound at RO/32 of a 1 GHz RO
     - unit testbench, worst of both simulators
   * - PLL3 stops while SYS runs on it
     - RO
     - 112 T_ref + 4 T_ro
     - 1.25 us
     - 1195 ns
   * - the reference stops while SYS is parked on it
     - RO
     - 400 T_ro
     - 12.8 us
     - 12283 ns
   * - the RO stops while SYS runs its boot setting on it
     - REF
     - 116 T_ref
     - 1.16 us
     - 1101 ns

The first and last rows count 32 + 4 sequencer cycles to read the source
stopped, 3 cycles to start the switch, 64 + 6 reference cycles to the kill
and 4 periods of the new source for its leg to open. In the middle row the
sequencer clock first moves to the RO, which takes 64 + 4 RO cycles to read
the reference lost and 128 + 12 to kill its leg and open the RO leg, and SYS
then takes 32 + 4, 3, 128 + 6 and 4 RO cycles in the same steps.

Divider
-------

The divider counts undivided clock cycles. For a divider N from 2 to 64
the output is a registered flop, high for floor(N/2) undivided cycles and
low for ceil(N/2) cycles from the start of each period. An odd N therefore
has a duty cycle of (N-1)/(2N), for example 1/3 at N = 3 and 31/63 at
N = 63. For N = 1 the undivided clock passes through a clock gate with its
own duty cycle.

- The sequencer sends the divider a value together with a one-bit tag. It
  flips the tag with every new value and holds both until the divider has
  echoed them, so at most one value is in flight. A target that changes
  again meanwhile goes out once the echo has come back.
- Value and tag cross into the undivided clock through two flops per bit.
  The divider takes them at the reload point, the end of its current output
  period, once the synchronizer has shown the same value and tag on two
  undivided cycles in a row. A stopped divider takes them at once. The
  earliest take is on the fifth undivided edge after the sequencer edge
  that sends the value.
- The divider returns the value it runs and the tag it took with it. Both
  change on the edge that starts the first period of the new value. They
  cross back into the sequencer clock through two flops per bit, and the
  echo counts once it reads the same on two cycles.
- The divider part of ``busy`` clears when the settled echo equals the
  value and tag held out and the held value is the target. On a slice
  sequenced from ``sys_clk``, ``busy`` reads 0 within 4 ``sys_clk`` cycles
  after the divider has taken the target.

From N = 1 to N >= 2, the last undivided pulse still passes and the first
divided period starts one undivided cycle later. From N >= 2 to N = 1, the
output stays low for one extra undivided cycle after the divided period.
While the mux is switching, the undivided clock does not run and the
divider holds its count and the value in flight.

Idle therefore means that the divider runs the programmed value. From the
first cycle in which ``busy`` reads 0, every divided period is the
target's, at any ratio of the undivided clock to ``sys_clk``. A target that
moves from A to B and back to A is sent as B, and A goes out only once B
has been echoed, so the divider runs at least one period of B and ``busy``
stays 1 until A has been echoed. A value sent just before the undivided
clock pauses on a switch to a source that does not start is taken when the
clock resumes, and the next value waits for that echo. The same holds when
a switch is abandoned for a second target (say PLL3/2 then REF/1).

SYS sends its divider from its own sequencer clock, so the tag and the echo
run on that clock, and the echo result returns to ``sys_clk`` with the rest
of the SYS status word. The SYS status also reads the running divider into
``sys_clk`` through two flops and stays busy until that copy has settled on
the target.

.. list-table:: Divider ports of shp_clk_div
   :header-rows: 1

   * - port
     - direction
     - clock
     - meaning
   * - ``div_i``
     - in
     - sequencer
     - divider 1 to 64, held until echoed
   * - ``div_tag_i``
     - in
     - sequencer
     - flips with every new value
   * - ``div_o``
     - out
     - undivided
     - running divider
   * - ``div_tag_o``
     - out
     - undivided
     - tag taken with the running divider

The slice ports are unchanged by the tag.

The divider testbench runs the sequencer's half of the handshake from this
text with ``sys_clk`` at 450 MHz, on the reference and on RO/32. It moves
the target from 2 to 5, 33 or 64 and back after one to at most 18
``sys_clk`` cycles, each at 24 phases of the divided period, and checks
every period after the first idle cycle. The clock generator testbench does
the same through CLK_CFG with NOC on PLL2 at 450 MHz while SYS runs on
RO/32 and on the reference (dividers 1 and 64, 2 and 33, 3 and 16, 2 and 5,
excursions of 1 to 3 ``sys_clk`` cycles, 8 phases). It also abandons a
switch to a stopped source at 24 phases of the second write.

Clock gate and clock-stop handshake
-----------------------------------

The gate enable is a flop on the falling edge of the undivided clock, so it
never moves near an edge of the divided clock and the gate latch takes it
cleanly whether the divided clock is high or low. In the cycle before each
rising edge of the divided clock the enable is set for that edge, from the
stop and throttle values synchronized in that cycle. ``clk_stop_req_i``
and ``clk_stop_arm_i`` first pass one register on ``sys_clk``, reset by
``core_rst_n`` (``clk_stop_req_i`` to 1), so the arm keeps its overlap
with the request and both reach the slices one ``sys_clk`` cycle after
they change. Every domain slice syncs three domain signals into its
undivided clock through two flops each: ``clk_stop_req_i[d]`` (reset
value 1), ``clk_stop_arm_i[d]`` and ``dev_qacceptn_i[d]`` (reset value
1). The slice stops when

``stop = clk_stop_req | (clk_stop_arm & !dev_qacceptn)``

so the gate closes on the device's accept while pd_ctl is in QUIESCE,
without waiting for ``clk_stop_req``.

- **Stop.** On the falling edge after ``stop`` is synchronized the enable
  goes low, so no rising edge passes from the next undivided edge on. On
  that next edge the slice reports gated, and if the divided clock is high
  the divided period ends early: the output falls on that edge, after a
  high phase of at least one undivided period. The counter is set to its
  reload point.
- **Run.** On the first undivided edge after ``stop`` falls the slice
  reports running, and on the edge after that the divider starts a new
  period with a rising edge (at divide 1 the first pulse comes one edge
  later).

Latency, in periods of the undivided clock, counted from the change of
``stop``: the last pulse starts at most 2 periods after ``stop`` rises and
the slice reports gated at most 3 periods after it. After ``stop`` falls
the slice reports running within 3 periods and the first pulse starts
within 4 periods, or 5 for a divider of 1.

A run that is stopped again as soon as the domain reads running (a clock
run under reset during the power-good count, for instance) still delivers
at least one whole pulse on every slice, because the new stop reaches the
gate no earlier than two undivided edges after the slice reported running.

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
divided pulse of every two, starting with the first. The decision is taken
for each rising edge of the divided clock in the undivided cycle before it
(at every edge for N = 1), so the first pulse removed is the first divided
rising edge at or after two undivided periods past the first synchronizer
edge, wherever in the divided period ``throttle_i`` rises. That is at most
N + 2 undivided periods after ``throttle_i`` rises. The pattern stops, with
the gate open, at the first decision after ``throttle_i`` falls. A stop
takes priority over the throttle, and the throttle does not change the
gated or running flags. After a restart the first pulse passes also under
the throttle, and the pattern continues from there.

The throttle counts as applied from the first ``sys_clk`` cycle after which
every rising edge of every COMPUTE clock follows the throttled pattern,
that is, comes two divided periods after the rising edge before it. Every
divided rising edge from two undivided periods after the first synchronizer
edge on is decided under the throttle, so only an edge that rises within
two undivided periods of ``throttle_i`` rising can still pass out of the
pattern. The throttle is therefore applied in the ``sys_clk`` cycle after
the one that holds those two undivided periods, whatever the divider. The
crit sample reaches ``throttle_i`` one or two ``sys_clk`` cycles after the
sampling edge (one from the raw compare, two from the filtered value). With ``sys_clk`` at 450
MHz this is at most 2 + 2 + 1 = 5 cycles with the COMPUTE PLL at 450 MHz
and 2 + 9 + 1 = 12 cycles at 100 MHz, within the 16-cycle target at every
divider. The first removed pulse itself comes later at large dividers,
because no pulse can be removed before the next divided rising edge. Both
figures are listed under Reset-release enable and throttle figures.

At the ports, the crit sample is the sys_clk edge that takes the crit code
(E0 of the thermal monitor), and the COMPUTE cluster clocks are slices 1 to
16, whose throttled pattern removes one divided pulse of every two. A rising
edge that passes where the pattern would have removed it
is an unthrottled edge. The limit is 16 sys_clk cycles at every divider and
OPP, so no unthrottled edge may come later than 16 cycles after the sample.
The figure is the largest distance from the sample to an unthrottled edge,
rounded up to whole cycles, over sample phases that place a cluster edge in
every cycle of the 16-cycle window. The time to the first removed pulse is
a second figure without a limit, because at a large divider the next
divided edge can itself be more than 16 cycles away.

Reset-release enable
--------------------

``slice_clk_o[c]`` is the mux output of slice c, before the divider and the
gate. It runs whenever the slice's source runs, also while the gate is
closed. ``rst_safe_o[c]`` is a flop on it. It is 0 in every undivided cycle
that may end with a rising edge of the divided clock and 1 in every other
cycle, so a flop on ``slice_clk_o[c]`` that changes only on an edge where
``rst_safe_o[c]`` was 1 never changes on a rising edge of the divided
clock. The reset outputs use it to release on the undivided clock (a
synchronizer on ``slice_clk_o``, released only when ``rst_safe_o`` is 1).

- At divide 1, and in the last cycle before the divider leaves divide 1,
  it is 1, because the output is then the undivided clock itself.
- At divide N from 2 to 64 it is 0 in exactly one cycle per divided
  period, the cycle before the rising edge.
- It can also be 0 in a cycle whose rising edge is then cancelled by a stop
  or a change to divide 1 that is still in the synchronizers.
- While the gate is closed it is 1, except in the cycle before the first
  pulse of a restart. A reset can therefore be released with the clocks
  gated.

A two-flop release on the undivided clock therefore costs at most three
undivided periods, whatever the divider.

Reset-release enable and throttle figures
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The divider's own testbench (``dv/unit/clkdiv``) checks, at every source
edge, that each divided pulse starts on an edge where ``rst_safe_o`` was 0
and each divide-1 pulse on an edge where it was 1, in steady state at
dividers 1, 2, 3, 7 and 64, across divider changes and with the gate
closed. It also times a two-flop release model gated by ``rst_safe_o``, and
places the throttle at every undivided cycle of the divided period with
three ``sys_clk`` phases, checking that exactly the pulses named above are
removed and that the throttle is applied within 16 cycles. The clock
generator testbench (``test_throttle_applied``) runs every COMPUTE clock on
PLL0 at 450 MHz and at 100 MHz with ``sys_clk`` at 450 MHz, at dividers 1,
2, 3, 7, 16 and 64 and eight crit phases each, and checks that every rising
edge later than 16 cycles after the crit sample comes two divided periods
after the one before it. The clock generator testbench runs the power-up order with a
retention restore on the three MEMCTL clocks at mixed sources and dividers:
a run under reset that is stopped as soon as the domain reads running, a
release with the clocks gated (within three undivided periods and with no
pulse), one restart, and releases with the clocks running that never land
on a divided rising edge. The figures are with ``sys_clk`` at 450 MHz and
include two ``sys_clk`` stages from the crit sample, the later of the two
cases. Both testbenches measured them (``make test-unit-clkdiv``,
``make test-unit-clkgen``). The release figure is the worst of
both simulators, whose random release times differ.

.. list-table::
   :header-rows: 1

   * - figure
     - divider
     - source at 450 MHz
     - source at 100 MHz
     - limit
   * - crit sample to throttle applied, worst phase (cycles)
     - 1, 2, 3, 7, 16, 64
     - 4
     - 11
     - 16
   * - crit sample to first removed pulse, worst phase (cycles)
     - 1
     - 5
     - 15
     - none
   * -
     - 2
     - 6
     - 20
     - none
   * -
     - 3
     - 7
     - 25
     - none
   * -
     - 7
     - 11
     - 43
     - none
   * -
     - 16
     - 20
     - 83
     - none
   * -
     - 64
     - 68
     - 299
     - none
   * - reset release, worst (source periods)
     - 1 to 64
     - 2.45
     -
     - 3

Droop stretching
----------------

The rules are those of `Droop-triggered clock stretching (shp_droop)`_.
This section states how the COMPUTE slices implement them and what the
implementation adds. Each COMPUTE divider holds a stretch block
(``shp_clk_stretch``) on its undivided clock, and each COMPUTE slice holds
a switch hold (``shp_clk_switch_hold``) on ``sys_clk`` between the priority
table and its sequencer. The other 24 slices have neither, and their
``droop_i``, ``droop_cfg_i`` bits and flags are unused or 0.

.. list-table:: Droop ports of shp_clkgen
   :header-rows: 1

   * - port
     - clock
     - meaning
   * - ``droop_i``
     - async
     - detector output of cluster n, to CLn_CORE (slice 1 + n) and CLn_MEM
       (slice 9 + n)
   * - ``droop_cfg_i``
     - ``sys_clk``, static
     - ``EN`` per cluster, ``HOLD`` and ``STEP`` (``droop_slice_cfg_t``)
   * - ``cap_level_i``
     - ``sys_clk``, changes at most once a microsecond per cluster
     - cap level of cluster n (0 none, k removes one divided edge of every
       9 - k), to CLn_CORE and CLn_MEM
   * - ``stretch_o``
     - ``sys_clk``
     - per cluster, OR of the two slices' synchronized stretching flags
       (release level deeper than the cap level the slice has taken)

Decision
~~~~~~~~

As for the throttle, the removal of each divided rising edge is decided in
the undivided cycle before it and written into the falling-edge gate
enable. The stretch block keeps on the rising edge a count of the edges
passed since the last removal (0 to 7), the release level and the number of
divided edges still to run at that level. From them it registers, for the
next edge, three armed flags: one for the throttle and one for the caught
droop, both set when the last decided edge passed, and one for level k, the
deeper of the release level and the cap level, set when at least 8 - k
edges have passed. An edge is removed when

``(throttle & throttle armed) | (caught droop & droop armed) | level armed``

where the caught droop is the catcher's synchronizer output and the droop
flag is armed only while ``EN`` is set. Every term is a flop, so the
throttle's AND of two flops becomes one AND-OR gate of six, and the half
period from the rising edge to the gate enable grows by one gate at most.
The pass count, the level and every comparison sit before the armed flags,
on the full undivided period.

The deepest level therefore acts in the first cycle in which the caught
droop is seen. The level register follows one edge later with level 7 and
keeps the pattern once the droop has gone. Level k removes the edge after
8 - k passes, so the deepest level and the throttle remove every other
edge and a removed edge is always followed by a pass.

Latencies
~~~~~~~~~

Counted in rising edges of the slice's undivided clock, E1 being the first
after ``droop_i`` rises and F1 the first after it falls. Where the first
synchronizer flop misses the change, every figure is one edge later.

.. list-table::
   :header-rows: 1

   * - event
     - edge
   * - catcher output seen
     - E2
   * - first divided rising edge decided at level 7
     - the first at or after E3
   * - stretching flag of the slice (level deeper than the cap level)
     - E3, and 2 to 3 ``sys_clk`` edges later on ``stretch_o``
   * - catcher output falls, droop longer than 3 undivided periods
     - F3
   * - catcher output falls, droop shorter than an undivided period
     - E6 (seen for 4 edges)
   * - ``EN``, ``HOLD`` or ``STEP`` change in force, counted from the
       first edge after the change
     - the fourth, so edges from the fifth on use it
   * - hush seen, acknowledge raised
     - the second and third edges after the hush rises
   * - new cap level in force, counted from the edge on which the first
       synchronizer flop takes it (C1)
     - divided edges from C1 + 4 on are decided under it

Every divided rising edge from E3 on is decided under level 7. Two edges in
a row can therefore pass only when the second rises by E2, that is within 2
undivided periods of ``droop_i`` rising (3 when the synchronizer resolves
late), which meets the D + 2 bound at every divider.

Release count
~~~~~~~~~~~~~

While the caught droop is seen with ``EN`` set, the level is 7 and the
count is ``HOLD``. Each decided edge after that lowers the count by one,
and the edge that takes it to 0 is the last of the level. The next level
then starts with ``STEP`` edges. A ``STEP`` below 8 acts as 8. The edge
decided in the cycle in which the caught droop falls is the first of
``HOLD``. With a ``HOLD`` of 0 the edges after the droop already run at
level 6, and that level keeps its full ``STEP``. A stop decides no edge, so
the count holds through it.

A new ``HOLD`` or ``STEP`` is loaded at the next level change. The running
level ends after the count it started with, which is one of the two
outcomes the droop section allows.

Switch window
~~~~~~~~~~~~~

A removal beside a switch would add a source period to the switch gap, and
the hush is what keeps it out. On a COMPUTE slice every new target of the
priority table waits in the switch hold:

#. The hold raises ``hush`` to the divider. The divider synchronizes it,
   from then on arms no removal, and one edge later raises its acknowledge,
   so every edge decided after the acknowledge rises passes.
#. The acknowledge returns through two ``sys_clk`` flops, and the hold then
   passes the target to the sequencer, which starts the switch as before.
#. The hush stays up while a target waits or the sequencer is busy. It
   drops once both are idle, which needs the new leg up, and the
   acknowledge has been seen.
#. The divider keeps arming nothing until an edge is decided with the hush
   seen low, and that edge passes. The pattern restarts from that pass at
   the level the slice holds, so under level 7 the edge after it is
   removed.

The handshake has four phases: the hush rises only with the acknowledge
low and falls only with it high, so an acknowledge left from one switch is
never taken for the next. The last edge of the old source and the first
edge of the new source therefore always pass, which is stronger than the
droop section asks. It costs one round trip before the switch, about 3
periods of the old source and 4 to 5 ``sys_clk`` cycles, and ``busy`` and
the monitor mask cover it.

Two cases go out without the acknowledge, and the divider then stops
removing only once it sees the hush, as the droop section allows:

- A failover target is passed in the cycle it arrives, as before, because
  its old source may have stopped.
- A target that has waited 255 ``sys_clk`` cycles goes out without the
  acknowledge, because a divider whose source has stopped cannot answer.
  The wait covers two round trips through the slowest legal source (3
  periods of 64 ns and 3 cycles, 199 ns at 450 MHz, each), one for the
  drop of the last hush and one for the rise of the new one, where 255
  cycles are 567 ns. A switch away from a stopped COMPUTE source without a
  loss flag starts that much later. The hush itself still moves only with
  its acknowledge, so a late acknowledge is never taken for a new one.

The throttle obeys the same window, so a throttle that rises during a
COMPUTE switch takes effect only after it.

Cap level
~~~~~~~~~

The cap level of cluster n reaches CLn_CORE and CLn_MEM through a
two-flop synchronizer and is taken only from two equal samples, like
``HOLD`` and ``STEP``. The slice then runs the deepest of three levels:
the throttle (level 7 on its own path), the droop release level, and the
cap level. The cap level enters only the level armed flag, which is a
rising-edge register, so the half period to the gate enable is unchanged.

- A cap level alone gives the pattern of its level: 8 - k edges pass and
  the next is removed. No two edges in a row are removed, a stop restarts
  the pattern with a pass, and no edge is removed inside the switch window.
  A divider change does not restart the pattern.
- A droop still selects level 7 at once. The release then steps down as
  above until the next step would be no deeper than the cap level, and it
  ends there: the release level drops to 0 and the cap level alone sets the
  pattern. A cap level that rises to or above the running release level
  ends the release at once in the same way. A release that has ended does
  not come back when the cap level falls later.
- A cap level that falls while a release runs above it lets the release
  run on to the new level.
- The stretching flag is 1 while the release level is deeper than the cap
  level taken. A cap alone never raises it, and at cap level 7 a droop
  does not raise it either, because the pattern does not change.

The unit that sets the cap level changes it at most once a microsecond,
and the take needs three undivided edges, so a take never misses a level.
The divided edge at the fourth undivided edge after the first flop takes
the level (C1 + 4) is the first one decided under it, and every edge
before it runs the old level. At divide 1 that is 4 undivided periods
after C1, at divide D the first divided edge at or after C1 + 4. Where the
first flop misses the change, the figure is one edge later.

Reset
~~~~~

The stretch block is reset with the divider (``aon_rst_ni`` released in the
undivided clock): level 0, count 0, ``EN`` 0, ``HOLD`` and ``STEP`` 16 (the
register reset values), cap level 0, one pass counted, no hush. The catcher's clear
starts at 1, so it empties on the edges it sees in reset. The switch hold
is reset with the sequencer (``aon_rst_ni`` released in ``sys_clk``), with
the boot target and no hush. A cold reset reaches the slices only through
``droop_cfg_i``, whose ``EN`` clears, so they release with the reset
``HOLD`` and ``STEP``. A warm reset does not reach them.

Droop figures
~~~~~~~~~~~~~

The divider testbench (``dv/unit/clkdiv``) follows every divided edge with
a model of the rules above and checks each decision against it, in both
simulators. Its cases are: the attack at dividers 1, 2, 3, 16 and 64, at
every undivided cycle of the divided period (at least three), from levels 0
to 7; droops of 0.3 and 0.8 undivided periods at every cycle; the release
at dividers 1 and 16 with ``HOLD`` 6 and ``STEP`` 8, ``HOLD`` 0 and ``STEP``
13 and ``HOLD`` 1 and ``STEP`` 9; the throttle over a droop and its
release; a droop during a stop and a stop in a release; ``EN`` cleared in a
droop that stays high; droops with ``EN`` clear; ``HOLD`` and ``STEP``
written in a stretch, ``STEP`` 3 included; and the hush at every cycle
under the droop and under the throttle, with ``sys_clk`` faster and slower
than the source. Every edge agreed with the model, and the bounds below
were checked apart from it. The clock generator testbench runs the same
model on all 16 COMPUTE clocks (attack at dividers 1, 2, 3 at every cycle
and at 16 and 64 at four phases, short droops, a release, throttle, stop,
``EN``, ``HOLD`` and ``STEP``) and moves the COMPUTE pair between a 400 MHz
and a 450 MHz PLL at divide 1 with droops landing at 48 points from 12 ns
before to 41 ns after ``compute_pll_sel_i`` changes.

.. list-table::
   :header-rows: 1

   * - figure
     - measured
     - limit
   * - latest start of two passed edges in a row after ``droop_i`` rose,
       dividers 1, 2, 3, 16, 64 (undivided periods)
     - 0.89, none, none, none, none
     - D + 2
   * - edges at each lighter level, dividers 1 and 16
     - ``STEP`` at every level and release
     - ``STEP``
   * - edges at level 7 after ``droop_i`` fell, divider 1 (``HOLD`` 6, 0)
     - 9, 3
     - ``HOLD`` + 3
   * - edges at level 7 after ``droop_i`` fell, divider 16 (``HOLD`` 6, 1)
     - 6, 1
     - ``HOLD`` + 1
   * - longest low phase of a COMPUTE clock in a pair move under droop
     - 7.43 ns (simulator), 7.30 ns (Verilator)
     - 10 ns (4 periods at 400 MHz)
   * - ``droop_i`` to ``stretch_o``, ``sys_clk`` at 250 MHz
     - 11.7 ns
     - none

Cap figures
~~~~~~~~~~~

The divider testbench adds these cases, each checked edge by edge against
the model: every cap level at dividers 1, 2, 3, 16 and 64 (removals
exactly 9 - k edges apart, flag low); the level change from none to 7 and
back at every undivided cycle of the divided period (at most eight) and
three ``sys_clk`` phases, at 450 and 100 MHz sources; a droop under cap
levels 2, 5, 6 and 7 at dividers 1, 3 and 16; a cap level raised over and
lowered under a running release; the throttle under cap levels 1, 4 and 7;
the hush and a stop under cap levels 7 and 4; and divider changes between
5, 3, 1, 2, 1, 16 and 3 under cap level 4. The clock generator testbench
runs every level on the 16 COMPUTE clocks at the divider pairs 1 and 3, 2
and 1, 3 and 2, 16 and 1, 64 and 16, with each cluster on another level,
checks the rate of every clock within two edges, and adds the level change
on both CL2 clocks at 12 phases, a droop under cap levels 2, 5 and 7, the
throttle over caps, and 24 pair moves at divide 1 under caps.

.. list-table::
   :header-rows: 1

   * - figure
     - measured
     - limit
   * - first divided edge under a new cap level after C1, dividers 1, 2,
       3, 16, 64 (undivided periods)
     - 4, 5, 6, 15, 63
     - D + 3
   * - edges from ``droop_i`` falling to the flag falling under cap level k
       (``HOLD`` 6, ``STEP`` 8, divider 1; k = 2, 5, 6)
     - 41, 17, 9
     - ``HOLD`` + (6 - k) ``STEP`` + 3
   * - longest low phase of a COMPUTE clock in a pair move under caps
     - 7.48 ns (simulator), 7.42 ns (Verilator)
     - 10 ns (4 periods at 400 MHz)

At the top level, with the droop ports tied to 0, the crit figures of the
target list are those of the throttle above at every divider and OPP, and
the COMPUTE raise takes 66, 74 and 66 cycles beyond regulator settle and
PLL lock (OPP 2 to 6, 0 to 7, and divided by 3; limit 200), about 9 to 14
cycles more than without the switch hold, with the longest cluster clock
stop 2.5, 1.5 and 2.5 ns.

Resets
------

- **POR and brownout** (``aon_rst_ni``): every slice starts on RO with
  divider 1, the RO leg on and the others off. The SYS sequencer clock
  starts on the reference. Every leg's clock into its gate is held low while
  the leg's source reset is asserted, so the POR pulse alone sets every gate
  and every flop of the clock path, whatever their start state and also on
  a source that does not toggle. The pre-divider starts at 32.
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
cycle after the sequencer. While ``core_rst_ni`` is asserted the status reads the
boot setting (RO, divider 1, not busy, no failover, not parked) and the mask
is 1.

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``src``
     - the leg the sequencer has requested, with the compute pair resolved
       to PLL0 or PLL1
   * - ``div``
     - the running divider as echoed from the undivided clock
   * - ``busy``
     - the target differs from the requested leg, a switch is in flight, a
       leg lingers, a COMPUTE target waits in the switch hold, or the
       divider has not yet echoed the target's value with the tag it was
       sent with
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
divider change, stop, run, throttle, droop stretch or failover, and in a
cold reset. The
only exceptions are the assertion of ``aon_rst_ni`` and a kill, which cuts
only a high phase longer than the difference of the two timeouts (320 ns on
the reference, 256 pre-divided RO cycles for REF, 64 for the REF leg of SYS
and of its sequencer clock). This assumes that a
source which toggles holds each level for at least half its own period.

Cell wrappers
-------------

Every gate on a clock or asynchronous reset net sits in one of these modules
of rtl/cells, so that synthesis keeps it and the constraints can name it by
module.

.. list-table::
   :header-rows: 1

   * - module
     - function
     - used for
   * - ``shp_clk_gate``
     - latch clock gate, enable passed while the clock is low
     - each mux leg, the divider's bypass and output gate
   * - ``shp_clk_mux_gate``
     - one ``shp_clk_gate`` per leg into one ``shp_clk_or``
     - output of every mux
   * - ``shp_clk_and``
     - clock AND with a level not timed to the clock
     - kill of a mux leg, and its hold in reset
   * - ``shp_clk_or``
     - clock OR of inputs of which at most one is high
     - mux output, and bypass with divided output in the divider
   * - ``shp_rst_comb``
     - AND of active-low resets
     - leg clear into the reset of the leg's request synchronizer
   * - ``shp_rst_sync``
     - reset synchronizer
     - every reset release in a source, slice or sequencer clock
   * - ``shp_rst_release``
     - one flop that releases a reset one edge after a synchronized reset
     - the pre-divider's flops, in groups of about a dozen, so that no reset
       net drives every flop at the full RO rate
   * - ``shp_sync_2ff``
     - two-flop synchronizer
     - every level crossing
   * - ``shp_pulse_catch``
     - asynchronous set, synchronizer and clear in the clock
     - the droop catcher of each COMPUTE slice
   * - ``shp_cdc_handshake``
     - four-phase crossing with held data
     - target of SYS into its sequencer clock

The mux gate and the clock OR also take ``rst_ni``, one bit per input,
which is the reset of the logic that drives that input. Only their one-hot
checks read it. Each check starts once every bit has fallen to 0, because an
input can hold a random start value until its first reset. The port drives
no logic and synthesis removes it.

Formal check
------------

The harness in ``formal/clk`` builds one COMPUTE slice at two sources (RO
leg and REF leg) from the unit's own modules: the switch hold, the
sequencer, both timers, the mux and the divider with its gate and stretch
block, with the clock cell wrappers they use. The two source clocks and the
sequencer clock are free inputs. A step is one tick of the global formal
clock, and a monitor on that clock counts how many steps each signal has
held its level. The assumptions are:

- source 0 holds each level for at least 2 steps and source 1 for at least
  3, the sequencer clock for at least 1, and each may stay at one level for
  ever and resume later,
- both sources are low while the reset is asserted (the first 2 steps),
- the target, divider (1 to 3) and its tag, loss flags, failover flag, stop,
  throttle, ``EN``, ``HOLD`` (0 to 3), ``STEP`` (8 to 11) and the cap level
  (0 to 7) are free at every sequencer edge, so a loss flag may also come
  for a live source, and
  the divider value and tag may change before an echo, which covers any
  sequence of values the sequencer could send,
- ``droop_i`` is free at every step,
- the timers are shortened to 1 and 2 timer cycles and the switch hold's
  timeout to 3 sequencer cycles.

The assertions run in three tasks:

- ``prove``: every level of the mux output and of the divided and gated
  output lasts at least 2 steps, the shorter of the two source half
  periods.
- ``stretch``: never two removed edges in a row; the first edge decided
  after a stop passes; no edge is removed unless the throttle or the caught
  droop with ``EN`` is seen or the deeper of the release and cap levels is
  not 0; under the throttle or the caught droop, an edge decided after a
  passed one is removed unless the hush is in force; nothing is removed
  while it is; the attack sets level 7; a release level gets lighter only
  by one and only after the edges it was entered with, or ends at 0 once it
  is no deeper than the cap level; and the pattern never runs lighter than
  the cap level taken, that is an edge decided after 8 - k passes under cap
  level k is removed unless the hush is in force or a stop came since the
  last removal.
- ``switch``: no edge is removed from the start of a switch until an edge
  has passed after the switch ended, for every switch that the sequencer
  starts with the hush acknowledged.

The last two are stated on the harness's own record of the decided edges
and of the switches. A few further assertions state intermediate facts
(the record's count equals the divider's, and the divider sees the hush
while the hold reads it acknowledged); they are true by themselves and let
PDR close the proofs.

All three proofs close unbounded by PDR (``make formal``): ``prove`` in
52 s of CPU time, ``stretch`` in 18 s and ``switch`` in 85 s, with the cap
level free. The monitor's
level ages saturate at 3, which keeps every comparison exact (no threshold
exceeds 3) and is what lets the pulse-width proof converge. A bounded check
of the pulse width to 60 steps and the cover run to 72 steps remain: a
divide by 3, a removal under the caught droop and a switch window opened
with the hush acknowledged under a droop are reached by step 43, a kill by
step 44, a removal at level 6 by step 51 and a completed switch to REF by
step 54. Loss flags no longer act on the sequencer, so the free loss flags
add no case.

None of the new properties holds vacuously. With a planted fault that lets
the release level remove one edge early, the bounded run of the
``stretch`` assertions fails ``FirstAfterStopPasses_A`` at step 43, and with
one that lets the droop arm a removal under the hush, that of
``NoRemovalInSwitch_A`` alone fails at step 43, and with one that lets the
armed flag take the cap level one undivided cycle late, that of the
``stretch`` assertions fails ``CapNotLighter_A`` at step 43. The properties also run in
the simulator as concurrent assertions: the pulse width on every generated
clock and every undivided clock of the clock generator testbench and on
the output of the divider testbench, the stretch rules in
``shp_clk_stretch``, and the switch rule through the assertions of the
stretch block and the switch hold and the clock generator testbench's
check of every COMPUTE edge against its model across pair moves.

Known limitations
-----------------

- A second loss while SYS is failed over (the reference and the RO both
  lost) leaves SYS stopped until ``aon_rst_ni``.
- A clear reaches a mux leg's gate latch asynchronously, and is issued
  only once the leg's source has read stopped for the first timeout. A
  source that resumes within the latch's setup window of that clear can
  still make the latch resolve late. The simulation assertion
  ``ClearOnlyStopped_A`` in the mux checks that no clear meets a leg that
  holds a request while its source has toggled within the last 40 ns.
- The monitors report a loss on ``sys_clk``, so they cannot move SYS off a
  source that has stopped. Only the stopped-source watch does, and a source
  that runs out of range but does not stop moves SYS only through the
  monitors while ``sys_clk`` runs.
- The pre-divided RO, the undivided clock of every slice, ``sys_clk``, the
  SYS sequencer clock and the PLLs do not run while ``aon_rst_ni`` is
  asserted, so a simulation resets their flops only on an edge of their reset
  net, where silicon holds them by the level. To give that edge from a random
  start, every ``shp_rst_sync`` clears its own flops at time 0 when its input
  starts at 0, and pulses its output high for one time step whenever its
  input falls or starts at 0. The mux legs' up and on flags and the
  handshake request of ``shp_cdc_handshake`` also read 0 while their source
  reset is asserted, and every functional reset output is asserted by
  ``core_rst_n`` directly. None of these changes what the silicon does. The
  testbench releases POR for four reference cycles before it asserts it, and
  nothing is specified or checked before POR has fallen once.
- The kill relies on a source stuck high for the whole second timeout. A
  source that toggles far below the slowest legal frequency can still have
  a long high phase cut, never a short one.
- The slice gate enable is a falling-edge flop, so the stop, throttle and
  period-point logic before it and the gate latch after it each have half
  an undivided period. At 450 MHz that is 1.1 ns, and the logic is a few
  gates deep.
- The first removed pulse comes later than 16 ``sys_clk`` cycles after the
  crit sample once the divided period approaches that (divide 13 and above
  at 450 MHz, divide 2 and above at 100 MHz), because no pulse can be
  removed before the next divided rising edge. The throttle itself is
  applied within the target at every divider.
- The removal into the slice gate enable is now one AND-OR gate of six
  flops where the throttle alone had an AND of two. No timing run has been
  made on this change; the gate is beside the divider's period-point logic,
  which stays the longest part of the half-period path.
- A failover target and a target that waited out the hold's timeout start
  their switch before the divider has acknowledged the hush, so an edge of
  the old source can still be removed then. Only the switches that the hold
  passes with the hush acknowledged are free of removals from their start.
- A throttle or droop that arrives during a COMPUTE switch removes nothing
  until the first edge on the new source has passed, so the crit figures
  hold only outside a switch.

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
``f * window / 100 MHz`` plus or minus one.

The edge counter and the difference are 20 bits wide, so the difference is
exact for any clock below 1.6 GHz over any window. The reported count is 16
bits and saturates: a window with 65535 edges or more reads 0xFFFF. A
saturated count is out of range whatever the limits (including HI 0xFFFF),
so a clock that runs too fast for its window fails after two windows instead
of wrapping to a plausible count. The register block refuses windows that
can saturate with a legal clock:

.. list-table::
   :header-rows: 1

   * - meters
     - fastest legal clock
     - longest window (``ref_clk`` cycles)
   * - 0 (RO after its pre-divider; the limit predates the RO_DIV floor of 4)
     - 1.5 GHz
     - 4368
   * - 1..12 (PLLs and generated clocks)
     - 450 MHz
     - 14562

The window is counted against ``f * window / 100 MHz + 1 <= 65534``, so a
legal clock never reads the saturated value. shp_clkmon itself takes any
window of 32 cycles or more.

The count reaches sys_clk as a toggle and held data. It is held for a whole
window, so a window must be longer than three sys_clk periods. The toggle
passes a two-flop synchronizer, and the failure state is updated on the
fourth sys_clk edge after the synchronized toggle changes (capture, two
stages of scaling, check).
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

A COMPUTE clock runs its cluster's cap level k from ``cap_level_i``
(meters of CL0_CORE and CL7_CORE). At level k it passes 8 - k of every
9 - k divided edges, so for k from 1 to 7 the scaled count is multiplied
by 9 - k and the limits by 8 - k:
``count * div * (9 - k)`` is compared against ``lo * (8 - k)`` and
``hi * (8 - k)``, exactly and with constant multiplies. ``div`` is 1 on RO
or REF. The level is taken with the count's limits. A window holds up to
one removed edge more or less than the pattern's rate, so the limits must
allow ``2 * div * (9 - k) / (8 - k)`` counts of margin at level k, at most
``4 * div``.

Checks
------

For each unmasked result of an enabled meter, in this order:

- ``count == 0``: the clock is lost. The meter fails at once and
  ``stat_o.lost[m]`` is set.
- ``count * div < lo``, ``count * div > hi`` (``div`` = 1 where no divider
  applies, both sides scaled by the cap level as above) or ``count``
  saturated at 0xFFFF: the window is out of range.
  The meter fails when the previous checked window of the same meter was
  also out of range.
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

A capped clock stays judged, against its pattern's rate. A change of its
cap level raises the mask for one cycle, so the window in which the change
is seen and the next two full windows are masked. The first result that
arrives after the change is not judged either, because its window may have
ended before the change reached the reference clock. A droop stretch deeper
than the cap is masked by ``droop_mask_i`` as before.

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
result after the reset ends. The sys_clk side of the REF-loss clear crossing
is also on ``aon_rst_ni`` (through its own ``shp_rst_sync``), so a reset of
sys_clk alone never clears the REF-loss flag.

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
     - a transition (including the boot transition and an abort) or a
       system OFF entry, stay or exit is running, or a transition is about to
       start because the effective target differs from ``cur`` and the rail
       is not waiting after an error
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

``err[r]`` has ``switch_timeout``, ``lock_timeout``, ``lock_lost``,
``vreg_timeout`` and ``refused``. More than one of the first four can be
set, because an abort can itself meet a second failure. ``refused`` is set
alone when the transition was refused (see NOC and SOC relock) and nothing
was changed.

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

On COMPUTE and NOC the regulator code of every step carries the AVS trim as
described in `Applying a trim`_, and the controller also runs the trim
steps of that section.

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
   ``slice_stat_i[c].src`` and no COMPUTE slice is busy, with the switch
   timeout (see Timeouts).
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
   ``failover``) and is not busy, with the switch timeout.
#. ``pll_en_o`` drops.
#. The new configuration is written on ``pll_cfg_o`` and the meter limits
   are set from the entry.
#. Once the synchronized lock reads low, ``pll_en_o`` rises. The controller
   waits for lock with the lock timeout counted from step 4, and lock must
   stay high for 16 cycles as on COMPUTE.
#. Return: every ``park_o`` bit drops. The controller waits until every
   slice it had parked reports neither ``parked`` nor busy, with the switch
   timeout.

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
therefore refused while one of these clocks runs on the PLL and its domain
is powered (``pd_state_i`` neither OFF nor FAULT):

- NOC: MEMCTL_PHY reports PLL2 as its source and MEMCTL is powered.
- SOC: HOST_PIPE reports PLL3 and HOST is powered, or UART reports PLL3
  and PERIPH is powered.

The gate does not matter, because IDLE gates these slices while their
domains keep their state, and a controller stopped for IDLE expects its
clock back at the old rate. ``pd_state_i`` is the ``state_o`` vector of the
domain controllers, on sys_clk.

A refused transition changes nothing: no regulator request, no park, ``cur``
stays, and ``err_evt`` is raised with only ``err.refused`` set. The rail then
waits as after an abort. With the reset SOC table no SOC transition needs a
relock, so the rule never refuses one. An NOC relock is possible while
MEMCTL is OFF or FAULT or MEMCTL_PHY runs on another source.
Coordinating a relock with DDR self-refresh is later work.

Aborts
------

Four failures abort a transition: a lock timeout, a lock lost before the
switch (step 4 above), a regulator timeout and a switch timeout (slices that
do not report a park, a move or a return in time). The controller records
the cause, puts the rail back as described below and raises ``err_evt``.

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
   * - switch timeout in the park (NOC, SOC)
     - drops every ``park_o`` bit and waits for the return, without touching
       the PLL; in a raise, a regulator step back to the old code
     - ``cur`` = old OPP on the old configuration, old voltage
   * - switch timeout in the COMPUTE move
     - flips ``compute_pll_sel_o`` back to the old PLL, which is still
       enabled and locked, waits for the slices to leave the new PLL and
       disables it; in a raise, a regulator step back to the old code
     - ``cur`` = old OPP on the old active PLL, old voltage
   * - switch timeout in the return (NOC, SOC)
     - ends the transition; in a lower the regulator step is skipped
     - ``cur`` = new OPP, the PLL runs the new configuration, the voltage is
       the new code in a raise and the old, higher code in a lower
   * - switch timeout in a wait that puts the rail back (the return after a
       park timeout, the move back, a return after a failed relock)
     - ends that wait and goes on with the next step of the abort; a slice
       still on the new COMPUTE PLL is left to clkgen's dead-source switch
       when that PLL is disabled
     - as for the abort in progress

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

The switch timeout is fixed at 10 microseconds (``SWITCH_TIMEOUT_US`` of
``shp_dvfs_pkg``) and restarts at each wait for slice reports: the park, the
COMPUTE move, the move back and the return. A slice switch costs two
synchronizer stages in each of the old and new source domains, the divider's
current period (at most 64 reference periods, 0.64 us) and clkgen's
dead-source timeout, so 10 microseconds is only reached when clkgen does not
answer.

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

System OFF
----------

In system OFF shp_aon_ctl raises ``aon_park_i`` (its ``pll_park_o``, a
sys_clk level) once every domain is OFF. shp_dvfs passes it through one more
two-flop synchronizer and answers on ``aon_parked_o``, a sys_clk flop, in a
four-phase handshake. sys_clk never stops: SYS is parked on the reference
like every other slice.

Each rail controller takes the request when it is idle. Entry:

#. Park: ``park_o[c]`` rises for every slice of the rail that reports one of
   the rail's PLLs as its source or is busy, COMPUTE slices on PLL0 or PLL1
   included. The controller waits until every parked slice reports
   ``parked`` (or ``failover``) and is not busy, with the switch timeout.
#. Every PLL of the rail is disabled (``pll_en_o`` low, so every PLL meter
   is masked).
#. Regulator step to the park code. Parked slices run on the reference, so
   this is the code of the lowest entry whose PLL setting runs at the
   reference rate or faster (``fbdiv`` at least ``refdiv`` times
   ``postdiv``), or of entry 7 if no entry does.
#. The rail is parked.

``aon_parked_o`` rises when all three rails are parked and ``aon_park_i``
is still high. When ``aon_park_i`` falls, each rail exits:

#. Regulator step back to the code it had when the entry started.
#. If a PLL ran on the rail at entry, that PLL (the active one of the
   COMPUTE pair) is enabled with its unchanged configuration and meter
   limits, and the lock rules of the PLL step apply (lock timeout, 16 stable
   cycles). Its meter stays masked until the return.
#. Return: every ``park_o`` bit drops and the controller waits for the
   slices with the switch timeout. A rail that had no running PLL at entry
   skips the lock step and returns only the slices that this entry parked
   (slices that were busy when it started). Slices that were already parked
   before the entry, after a failed exit, stay on the reference until the
   next relock, because their PLL is disabled.

``aon_parked_o`` falls when every rail has finished its exit and
``aon_park_i`` is low. Voltage therefore always rises before frequency, and
the spare of the COMPUTE pair stays disabled throughout.
``compute_pll_sel_o``, ``cur`` and the PLL configurations do not change, and
neither DVFS_DONE nor a meter failure is raised: parked slices are masked by
clkgen and disabled or relocking PLLs by ``src_mask_o``.

.. list-table:: Requests that meet the OFF park
   :header-rows: 1

   * - case
     - outcome
   * - ``aon_park_i`` rises during an OPP transition
     - the transition runs to its end (DVFS_DONE, or DVFS_ERR after an
       abort), then the rail parks; the exit restores the OPP it reached
   * - OPP_REQ write or cap change while parked or exiting
     - held; the rail starts the transition after the exit, as for a request
       during a transition
   * - ``aon_park_i`` falls before ``aon_parked_o`` has risen
     - each rail finishes its entry and exits at once; ``aon_parked_o``
       stays low

.. list-table:: Failures in OFF
   :header-rows: 1

   * - failure
     - outcome
   * - switch timeout in the entry park
     - the PLL is disabled anyway and clkgen moves a slice still on it with
       its dead-source switch
   * - regulator timeout in the entry
     - the rail parks with the voltage between the two codes
   * - regulator timeout in the exit
     - the exit ends there: the PLL stays disabled, the slices stay parked
       on the reference and the rail has no running PLL
   * - lock timeout or lock lost in the exit
     - no second attempt: the PLL is disabled, the slices stay parked on the
       reference and the rail has no running PLL
   * - switch timeout in the exit return
     - the exit ends

Any failure of an OFF episode is reported once, with all its causes, by
``err_evt`` at the end of the exit, and the rail then waits as after an
abort. A rail left without a running PLL relocks on the next OPP_REQ write
(any OPP) and then returns its parked slices, as after a failed boot
transition. ``aon_parked_o`` still falls, so the system leaves OFF with that
rail's clocks on the reference.

Lowest COMPUTE code
-------------------

``compute_code_o`` is the lowest regulator code that the COMPUTE rail may be
at, from which shp_droop sets its detector thresholds. Every regulator step of
the rail counts: transitions, the thermal cap, the OFF park and its exit, and
the AVS trim steps.

- A step to a code below ``compute_code_o`` takes that code in the cycle in
  which ``vreg_req_o`` rises, so a threshold below it falls before the voltage
  does.
- A step to a higher code leaves it unchanged until the controller has seen
  the synchronized ack. It takes the new code in the cycle in which
  ``vreg_req_o`` falls, so it rises only once the voltage has.
- A step that times out leaves it where it is, at or below both the old and
  the new code.

It is a sys_clk flop and resets to 0, the code that ``vreg_code_o`` presents
in reset. It is therefore never above the code the regulator last settled to,
nor above the code of a request that is still high.

Ports
-----

.. list-table:: shp_dvfs
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``us_tick_i``
     - in
     - 1
     - microsecond tick
   * - ``cfg_i``
     - in
     - ``dvfs_cfg_t``
     - OPP requests, tables and timeouts from shp_regs
   * - ``stat_o``
     - out
     - ``dvfs_stat_t``
     - status and events per rail (see Status)
   * - ``therm_cap_i``
     - in
     - 3 x 3
     - thermal cap per rail, 7 for none
   * - ``slice_stat_i``
     - in
     - 40 x ``slice_stat_t``
     - slice status from shp_clkgen
   * - ``pd_state_i``
     - in
     - 24 x ``pd_state_e``
     - domain states, for the relock rule
   * - ``park_o``
     - out
     - 40
     - slices to park on the reference
   * - ``compute_pll_sel_o``
     - out
     - 1
     - active PLL of the COMPUTE pair
   * - ``src_mask_o``
     - out
     - 6
     - meter masks of the sources (see Meter masking and limits)
   * - ``pll_lo_o``, ``pll_hi_o``
     - out
     - 4 x 16 each
     - meter limits of each PLL
   * - ``aon_park_i``, ``aon_parked_o``
     - in, out
     - 1 each
     - system OFF handshake with shp_aon_ctl
   * - ``pll_en_o``, ``pll_cfg_o``, ``pll_lock_i``
     - out, out, in
     - 4, 4 x ``pll_cfg_t``, 4
     - PLL port (lock asynchronous)
   * - ``vreg_code_o``, ``vreg_req_o``, ``vreg_ack_i``
     - out, out, in
     - 3 x 8, 3, 3
     - regulator port per rail (ack asynchronous)
   * - ``trim_i``, ``trim_rsp_o``
     - in, out
     - 2 x ``trim_t``, 2 x ``trim_rsp_t``
     - wanted trims and their answers, COMPUTE and NOC (see Applying a trim)
   * - ``compute_code_o``
     - out
     - 8
     - lowest code of the COMPUTE rail, to shp_droop

Adaptive voltage scaling (shp_avs)
==================================

The OPP table gives each rail a nominal regulator code that covers the
slowest part at the hottest die. Adaptive voltage scaling (AVS) trims the
COMPUTE and NOC rails from ten on-die critical-path monitors (CPMs), so a
fast part or a cool die runs below nominal and an aged part above it. SOC
has no AVS, because it carries SYS and the fixed-rate clocks and a monitor
could not tell which rate the rail must carry.

shp_avs holds a signed trim per rail, the wanted trim, and decides it from
the monitors. shp_dvfs keeps sole ownership of the regulator port: it runs
every trim change as an ordinary regulator step and reports the trim that
the regulator has settled to, the applied trim. The regulator code of a
trimmed rail is always clamp(VCODE[cur] + applied trim, 0, 255).

The unit runs on ``sys_clk`` and is reset by ``core_rst_n``. A warm reset
does not reach it, so AVS keeps running through a warm reset as DVFS does. A
cold reset returns every trim to 0, because shp_avs and shp_dvfs both reset.

Monitors
--------

.. list-table::
   :header-rows: 1

   * - Monitor m
     - Domain
     - Rail
   * - 0 to 7
     - CL0 to CL7
     - COMPUTE
   * - 8
     - NOC
     - NOC
   * - 9
     - MEMCTL
     - NOC

A CPM is a replica of its domain's critical path followed by a tapped delay
line. It is clocked from its rail's PLL (the active PLL of the COMPUTE pair)
ahead of every slice divider and gate, so its code is the margin at the
fastest rate the rail carries. The code counts delay-line taps of slack, and
a larger code means more margin.

The port of each monitor is a four-phase handshake with held data.
``cpm_req_o[m]`` is a ``sys_clk`` flop. ``cpm_ack_i[m]`` and
``cpm_code_i[m]`` come from the monitor's clock, and the code is held while
the ack is high. The ack passes a two-flop synchronizer, and the code is
captured in the first cycle in which the synchronized ack reads 1, so it is
stable by then. A request is raised only while the synchronized ack reads 0,
and it falls in the cycle after the capture. The isolation clamp of
``cpm_ack_i`` is 0, so a monitor of a powered-off domain never answers.

Monitor m is live when ``pd_state`` of its domain is NORMAL and
``CPM_MASK[m]`` is 0.

The loop
--------

Each rail runs one loop while ``AVS_CTRL.EN`` is set and the loop is neither
frozen, held nor stopped (see below).

Samples
~~~~~~~

A period counter counts ``us_tick`` pulses. A sample starts when
``AVS_CTRL.PERIOD`` ticks have passed since the start of the last sample, no
sample is running and no trim step is outstanding. At the start every live
monitor of the rail is requested at once, and the set of live monitors is
recorded as ``AVS_STAT.LIVE``. The sample ends when each requested monitor
has answered, timed out or been dropped.

- A requested monitor whose domain leaves NORMAL is dropped: its request
  falls, its answer is not taken and no error is set.
- A requested monitor that has not answered after ``CPM_TIMEOUT``
  microsecond ticks is left out of the sample, its request falls and
  ``AVS_ERR.CPM_TIMEOUT`` of the rail is set. The timeout counts like the
  DVFS timeouts: it expires on the tick that brings the count to the limit.
- A monitor that was dropped or timed out is requested again only after its
  synchronized ack reads 0.

A monitored domain that reaches NORMAL while the loop is running starts a
sample at once, without waiting for the period, as soon as no sample is
running and no step is outstanding.

Decisions
~~~~~~~~~

Every answer is compared with ``AVS_WIN.CRIT`` in the cycle it is captured.
An answer below CRIT acts at once: the wanted trim becomes max(trim, 0) +
STEP_UP, ``AVS_ERR.CRIT`` is set, and the rest of the sample takes no further
decision (its answers are still collected for MARGIN). At most one CRIT step
is taken per sample.

Otherwise the decision is taken when the sample ends, on the minimum of its
answers (``AVS_STAT.MARGIN``):

.. list-table::
   :header-rows: 1

   * - minimum
     - decision
   * - below LO
     - up: trim + STEP_UP
   * - above HI for DOWN_COUNT samples in a row
     - down: trim - 1
   * - otherwise
     - hold
   * - no answer (no live monitor, or every one timed out or dropped)
     - clear: trim becomes max(trim, 0)

The run of samples above HI restarts after every applied step, every up,
CRIT and clear decision, and every sample that is not above HI. The trim is
bounded to -MAX_DOWN and +MAX_UP of ``AVS_LIMIT``. An up or CRIT decision
whose result before the bound would exceed MAX_UP sets ``AVS_ERR.CEILING``
and the trim goes to MAX_UP. A down decision at -MAX_DOWN holds.

One step outstanding
~~~~~~~~~~~~~~~~~~~~

After a decision that changes the wanted trim, the next sample waits until
the rail controller has ended a step that applied this value (the applied
trim equals the wanted trim after a step end). So the loop never decides on
a voltage that has not settled, and it never has more than one step
outstanding.

Freeze, hold and stop
~~~~~~~~~~~~~~~~~~~~~

A freeze abandons the sample in progress (every request falls, no decision)
and clears the negative part of the wanted trim in the cycle it starts, and
no sample starts while it lasts. A hold keeps samples running but takes no
down decision. A stop ends the loop until firmware writes AVS_CTRL.

.. list-table::
   :header-rows: 1

   * - cause
     - effect
     - until
   * - rail busy in shp_dvfs (``stat.rail[r].busy``: a transition, a
       pending transition, or a system OFF park, stay or exit)
     - freeze
     - busy falls
   * - system mode busy (``mode_busy`` of shp_aon_ctl) or hot shutdown
     - freeze
     - both fall
   * - ``failover`` of any slice whose clock is on the rail
     - freeze
     - every such flag is cleared by firmware
   * - a domain with a clock on the rail leaves OFF or FAULT for a state
       other than these two (power-up start)
     - negative part cleared once, then hold
     - the domain is NORMAL and, where it has a monitor, a sample holding
       that monitor's answer has ended, or it is OFF or FAULT again
   * - regulator timeout during a trim step
     - stop, ``AVS_ERR.VREG_TIMEOUT``
     - an AVS_CTRL write of the rail
   * - ``AVS_CTRL.EN`` cleared
     - the wanted trim becomes 0 and no sample starts
     - EN set again

Clearing the negative part means the wanted trim becomes max(trim, 0). The
domains with a clock on the rail are those of the clock table's rail column
(CL0 to CL7 and CL0_MEM to CL7_MEM on COMPUTE, NOC, MEMCTL, L2 and DMA on
NOC). The power-up clear applies to domains without a monitor too. A
domain whose power-up is cancelled ends its hold when it is OFF again, and
one whose power-up fails ends it in FAULT. A retry from FAULT is a new
power-up start.

Applying a trim
---------------

shp_dvfs reads the wanted trim of the rail (``trim_i[r]``) when it starts a
regulator step, never when the value changes, so a trim that a freeze has
cleared is never applied late.

- **Trim step.** When the rail is idle (no transition, no pending
  transition, no system OFF park) and the wanted trim differs from the
  applied trim, the controller runs a regulator step with code
  clamp(VCODE[cur] + wanted, 0, 255). A wanted trim above the applied trim
  is stepped before a pending transition starts. A step already running is
  always finished before a transition starts, because a regulator handshake
  cannot be withdrawn. A trim step is not a transition and does not set
  ``stat_o.rail[r].busy``, because busy freezes the loop that asked for the
  step. VCODE[cur] is read from the table when the step starts, so a table
  write to the running entry takes effect with the next trim step.
- **Transitions.** A transition takes t = max(wanted, 0) when it starts. A
  raise steps to VCODE[b] + t before the frequency rises, and a lower steps
  to VCODE[b] + t after the frequency falls. A transition with no regulator
  step left after an abort keeps its old applied trim. The regulator step
  back of an aborted raise returns to the old code with a negative applied
  trim dropped (VCODE[a] in place of VCODE[a] + applied), like the OFF exit
  below.
- **System OFF.** The entry's park code carries no trim. The exit steps
  back to VCODE[cur] + max(applied, 0), where applied is the trim applied
  when the entry started.
- **Boot.** No trim step runs before the boot transition of the rail has
  ended.

The applied trim (``trim_rsp_o[r].applied``) changes when a step's
synchronized ack is seen, together with ``step_end``, or when a transition
or OFF exit ends its regulator step. A trim step that times out raises
``step_end`` with ``timeout``, sets the applied trim to the lower of the old
and the new value, and raises no DVFS error. Its wanted value is not tried
again until the loop is restarted, because shp_avs stops the loop and takes
the applied trim as its wanted trim. A regulator timeout in a transition or
an OFF exit also leaves the lower of the two, and the OFF entry does not
change the applied trim. ``step_end`` is raised only for trim steps. ``busy``
is high while a trim step runs and in the cycle in which the idle controller
starts one.

In the cycle in which ``step_end`` is high the controller starts neither a
trim step nor a transition, so that the wanted trim can answer the step end
first. When the rail is idle and the synchronized ack is low, the code of a
trim step is driven in the cycle after ``trim_i`` changes, with the request
low, and the request rises one cycle later.

Reset release on a trimmed rail
-------------------------------

``trim_hold_i`` of a domain controller is 1 while the applied trim of a rail
on which the domain has a clock is below 0. A controller that reaches
PD_RESET on a power-up keeps ``soft_rst_hold_o`` asserted and does not leave
PD_RESET while it is 1. The clearing step that makes it 0 is issued when the
power-up starts, so it overlaps the switch ramp and the power-good count.
With AVS disabled the applied trim is 0 and every power-up figure is
unchanged.

A controller that reaches PD_RESET on the unwind of a cancelled power-down
does not wait for the trim. Its reset was never asserted, and the domain was
running at that trim when the power-down started. A wait there would have
no bound, because a clearing step is started only when a domain leaves OFF
and a trim fault ends only a held reset. The unwind leaves PD_RESET at the
first edge at which ``rst_released_i`` reads 1, whatever ``trim_hold_i`` is.

When the trim hold ends, ``soft_rst_hold_o`` drops at the first edge at
which ``clk_stopped_i`` also reads 1, so a delayed release still happens
with the clocks gated. The controller leaves PD_RESET only once its own
hold has dropped and ``rst_released_i`` reads 1.

A regulator that never answers would hold such a power-up in PD_RESET for
ever, so a trim step that times out ends it. ``trim_fault_i`` of a domain
controller is 1 in the cycle in which a trim step of a rail on which the
domain has a clock ends in a regulator timeout (``step_end`` and
``timeout`` of ``trim_rsp``) and the applied trim of that rail, which the
timed-out step has just set to the lower of its old and new values, is below
0. A controller in PD_RESET that still holds its reset then parks the domain
in FAULT with PD_ERR.TRIM (Trim fault in the power section).

- While a domain waits in PD_RESET its power-up hold keeps the wanted trim at
  0 or above, so the rail controller keeps stepping the rail. The wait ends
  when a step (a trim step or the regulator step of a transition) brings
  the applied trim to 0 or above, or when a trim step times out.
- At the step end that faults the domain its hold is still on, so the
  wanted trim becomes max(applied, 0) (see the implementation rules) and
  one more clearing step runs after it. The hold ends when the domain
  enters FAULT.
- A retry from FAULT starts a new clearing step and a new hold, as a
  power-up from OFF does.

shp_avs drives both signals (``trim_hold_o`` and ``trim_fault_o``, one bit
per domain) straight from the ``trim_rsp`` flops of the rail controllers,
without a register of its own, so they follow the applied trim in the same
cycle.

Errors and status
-----------------

Each error sets its bit of AVS_ERR for the rail and the AVS cause of
IRQ_STATUS. ``AVS_STAT.BUSY`` is 1 while a sample runs or a step is
outstanding. ``AVS_STAT.HOLD`` is 1 while the loop is frozen, held or
stopped. ``AVS_STAT.TRIM`` is the applied trim from shp_dvfs.

Latency
-------

An answer below CRIT leads to the rail's regulator request within 8
``sys_clk`` cycles of the monitor's ack edge at the port, whatever the other
monitors of the sample do. When a regulator step is already running, the
request follows within 8 cycles of the end of that step.

.. list-table::
   :header-rows: 1

   * - stage
     - cycles
   * - ack synchronizer
     - 2 to 3
   * - capture and CRIT compare
     - 1
   * - wanted trim register
     - 1
   * - trim step start, code driven with the request low
     - 1
   * - request raised
     - 1

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - OPP_REQ write while a trim step runs
     - the step ends, then the transition starts with max(wanted, 0)
   * - OPP_REQ write while an up decision is waiting for the rail
     - the up step runs first, then the transition
   * - down decision during a running step, then a raise
     - the transition clears the negative part, so the down value is never
       applied at the new frequency
   * - CRIT answer and a thermal cap lower in the same cycle
     - the CRIT step runs first, then the lower, at max(trim, 0)
   * - power-up start while a down step runs
     - the down step ends, then the clearing step runs before the reset
       release
   * - AVS_CTRL write while a sample runs
     - the new values act from the next sample; an EN clear freezes at once
   * - AVS_WIN write with CRIT < LO < HI broken
     - refused with PSLVERR, nothing changes

Implementation rules
--------------------

The rules above leave a few choices to the implementation. shp_avs makes
them as follows.

- CRIT, LO, HI, DOWN_COUNT, STEP_UP, MAX_DOWN and MAX_UP are taken when a
  sample starts. EN, PERIOD, CPM_MASK and CPM_TIMEOUT act at once. A limit
  written between samples moves the trim only at the next decision, and every
  decision result is bounded to the limits of its sample.
- The period counter is held at 0 while EN is 0 or the loop is stopped, so
  the first sample after EN is set or after a restart comes PERIOD ticks
  later.
- A sample starts only while the wanted and applied trims are equal and the
  rail controller reports no trim step (``trim_rsp.busy``, which is high from
  the cycle in which the idle controller starts a step until it ends). A step
  started in the cycle a freeze began therefore still holds the next sample
  back, although the freeze has made the two trims equal again.
- A power-up hold ends only on an answer to a request made after the
  power-up start. An answer that a monitor gave before its domain was
  powered down and up again, in a sample still running, does not count.
- No sample starts in the first two cycles after a reset, while the ack
  synchronizers fill, because a monitor can still hold the ack of a request
  that the reset withdrew.
- The decision on the minimum is taken 5 cycles after the last request of the
  sample has ended, because the minimum and the window compare are
  registered. A freeze, stop or EN clear in those cycles cancels it.
- The run of samples above HI also restarts on a freeze, a stop and an EN
  clear. A sample that ends while the loop is held does not count towards it.
- Only the answer that takes the CRIT step of a sample raises
  ``err_evt.crit``. An answer captured in the cycle before a freeze still
  takes its CRIT step.
- A CPM_TIMEOUT value of 0 behaves as 1. Timeouts of several monitors of a
  rail in one cycle give one ``err_evt.cpm_timeout`` pulse.
- A monitored domain that enters NORMAL from any state starts an early
  sample. A domain whose monitor is masked is treated as a domain without a
  monitor, so its power-up hold ends when it reaches NORMAL.
- A trim step that times out while the loop is frozen or held sets the wanted
  trim to max(applied, 0) instead of the applied trim. Otherwise a timed-out
  down step that was running when a power-up started would leave the applied
  trim below 0 with no step to raise it, and the domain would wait in
  PD_RESET for a step that never comes.
- ``failover`` passes one register before it freezes the loop.
- AVS_STAT.LIVE is recorded when a sample starts, also for a sample that
  gets no answer.

The wanted trim changes on the fourth ``sys_clk`` edge after the monitor's
ack edge (two synchronizer edges, capture with the CRIT compare, the wanted
trim register), or on the fifth where the first synchronizer flop misses the
ack. The latency table allows 5 cycles up to ``trim_o``.

Ports
-----

.. list-table:: shp_avs
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``us_tick_i``
     - in
     - microsecond tick in ``sys_clk``
   * - ``cfg_i``
     - in
     - ``avs_cfg_t`` from shp_regs
   * - ``stat_o``
     - out
     - ``avs_stat_t`` to shp_regs
   * - ``pd_state_i``
     - in
     - ``pd_state_e`` of every domain
   * - ``slice_stat_i``
     - in
     - shp_clkgen slice status, for ``failover``
   * - ``rail_busy_i``
     - in
     - ``stat.rail[r].busy`` of shp_dvfs, COMPUTE and NOC
   * - ``mode_busy_i``, ``hot_shutdown_i``
     - in
     - system mode and hot shutdown levels on ``sys_clk``
   * - ``trim_o``
     - out
     - wanted trim per rail, ``trim_t``
   * - ``trim_rsp_i``
     - in
     - ``trim_rsp_t`` per rail from shp_dvfs
   * - ``trim_hold_o``
     - out
     - per domain, ``trim_hold_i`` of its controller
   * - ``trim_fault_o``
     - out
     - per domain, ``trim_fault_i`` of its controller
   * - ``cpm_req_o``, ``cpm_ack_i``, ``cpm_code_i``
     - 
     - monitor ports of the top

shp_dvfs gains ``trim_i`` and ``trim_rsp_o`` (``NUM_AVS_RAILS`` entries,
COMPUTE and NOC), and shp_pd_ctl gains ``trim_hold_i`` and ``trim_fault_i``.

Formal checks
-------------

The harness in ``formal/avs`` builds the NOC loop with its two monitors
(NOC and MEMCTL) and the whole NOC rail controller, with the regulator ack
through a two-flop synchronizer as in shp_dvfs. We use the controller itself
rather than a model of its trim interface, because the ownership property is
about the controller, and PDR still proves it in seconds. L2 stands for the
domains without a monitor, and every other domain stays OFF. The OPP table is
fixed: entry e has code 100 + 8e and a PLL rate that rises with e. MAX_DOWN
and MAX_UP are free from 0 to 3, so every trim lies within -3 and +3 and the
trim in a request code is its distance to the nearest code of the table. The
lock and regulator timeouts are 2 microseconds.

Every other input is free: each AVS_CTRL, AVS_WIN and AVS_LIMIT field
(PERIOD and DOWN_COUNT from 0 to 3), the control write, CPM_MASK, CPM_TIMEOUT
(0 to 3), the states of NOC, MEMCTL and L2, mode busy, hot shutdown, OPP
requests, system OFF, PLL lock, the status of the NOC and MEMCTL_PHY slices
(failover included), the microsecond tick, the regulator ack and the monitor
acks and codes. The assumptions describe the environment only:

- an ack rises only after its request has been seen high since the last
  rise, and falls only after the request was seen low; no answer has to come;
- a monitor holds its code while its ack is high;
- system OFF and slices on the rail's PLL come only after the boot transition
  has requested its first code.

A step's trim is read when the controller leaves idle, so the guards of
property (b) count from the following cycle. Steps that start before the
boot transition has ended are left out, because their code comes from reset.
Every property is also a concurrent assertion in ``shp_avs_formal_sva``,
which the unit testbench ``avsformal`` binds into the harness and runs for
400,000 cycles under random answers, together with checks of the
assumptions.

.. list-table::
   :header-rows: 1

   * - Property
     - Engine
     - Result
   * - (a) a trim step and a transition or OFF step never own the regulator
       handshake at once, a request always has an owner and keeps it while
       high, the code changes only while the request and the synchronized
       ack are low, and a request rises only with the synchronized ack low
     - PDR
     - proved, unbounded
   * - (b) a step that the controller starts after a transition start or
       after a rail domain leaves OFF or FAULT carries no negative trim until
       a sample started after the transition has ended, or for the domain
       until it is OFF or FAULT again or NORMAL and, where it has a watched
       monitor, a sample started while it was NORMAL has ended
     - PDR
     - proved, unbounded
   * - (c) no sample starts unless the wanted trim equals the applied trim
       and the rail controller is idle
     - PDR
     - proved, unbounded
   * - reachability of a negative trim request, a raise, a sample after a
       transition and a power-up, a down decision after a transition and an
       up step while a domain powers up
     - smtbmc cover
     - all reached within 21 steps

The four jobs take about 140 CPU seconds, most of it the PDR run of (b).
Property (b) follows the rule of this section for domains without a monitor,
whose hold ends at NORMAL. A stricter form that waits for a sample started
after such a domain is NORMAL fails, because a sample begun during its
power-up may end after it and decide down.

Droop-triggered clock stretching (shp_droop)
============================================

A load step in a cluster pulls its local supply down for tens of
nanoseconds, faster than the regulator can answer. Each cluster CLn has one
droop detector on its supply. The detector compares the local voltage with
a threshold code from the PRCM and raises ``droop_i[n]`` while the voltage
is below it. The PRCM answers by removing rising edges of that cluster's
two clocks (CLn_CORE and CLn_MEM) within a few source periods, so the
cycles that run through the droop get more time, and then gives the rate
back in steps so that the return does not cause a second droop. NOC and
SOC have no detector.

The work is split by speed. The attack and the release run in the 16
COMPUTE slices of shp_clkgen, on each slice's undivided clock. shp_droop,
on ``sys_clk``, drives the detectors, counts the droops, finds stuck
detectors and masks the clock meters.

Detector port
-------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Meaning
   * - ``droop_en_o``
     - out
     - 8
     - sys_clk
     - detector enable, ``DROOP_CTRL.EN[n]``
   * - ``droop_thresh_o``
     - out
     - 8 x 8
     - sys_clk
     - threshold on the regulator's code scale
   * - ``droop_i``
     - in
     - 8
     - async
     - high while the local supply is below the threshold

The isolation clamp of ``droop_i`` is 0, so a cluster that is off never
reports a droop. The PRCM does not require a disabled detector to hold its
output low, and it treats ``droop_i`` the same whatever ``droop_en_o``
shows.

Threshold
---------

The COMPUTE voltage moves with every OPP step, thermal cap and AVS trim, so
the threshold is kept a margin below the rail's code:

``droop_thresh_o[n]`` = max(code - ``DROOP_MARGIN[n]``, 0)

where code is the COMPUTE rail's lowest code of the moment, reported by
shp_dvfs (``compute_code_o``). On a regulator step down the code is the new
code from the cycle the request is raised, so the threshold falls before
the voltage does. On a step up it is the old code until the ack has been
seen, so the threshold rises only once the voltage has. Every regulator
step of the rail counts, AVS trim steps and the system OFF park included.
The threshold follows a code or margin change within 2 ``sys_clk`` cycles.

Stretch levels
--------------

A clock is stretched by removing rising edges at the slice's gate, the same
gate and falling-edge enable that the thermal throttle uses. The cycle in
which an edge is removed lasts two divided periods, and no pulse is
shortened.

.. list-table::
   :header-rows: 1

   * - Level
     - Pattern
   * - 7 (deepest)
     - one edge of every 2 removed
   * - 6 to 1
     - one edge of every N removed, N = 9 - level (3 to 8)
   * - 0 (none)
     - no edge removed

Two divided edges in a row are never removed. A pattern counts the divided
edges that pass the mux and divider; a removed edge is the last of its
group of N. The slice reports a stretching flag while its droop level is
deeper than the cap level it has taken (see `Activity-based power capping
(shp_pcap)`_), so the cap alone never raises the flag.

Attack
------

On each COMPUTE slice (CLn_CORE and CLn_MEM take ``droop_i[n]``) a rising
edge of ``droop_i`` sets a pulse catcher, which holds the edge until the
undivided clock has sampled it and is cleared from that clock. A droop
shorter than an undivided period is therefore caught. The caught level is synchronized on the undivided clock
and, while the cluster's ``DROOP_CTRL.EN`` bit is set, selects level 7
through the throttle's own path. ``EN`` reaches the slice as a static value
through a synchronizer. From D + 2 undivided periods after ``droop_i``
rises, where D is the slice's divider, no two divided edges in a row pass,
whatever level or phase the pattern was in.

A detector that is already high when ``EN`` is set starts the attack as if
it had risen then.

Release
-------

Level 7 holds while the caught droop is high and for ``HOLD`` divided
periods after it falls. The pattern then gets one level lighter every
``STEP`` divided periods (levels 6, 5 and so on down to 1), and then goes to
0. A full release takes ``HOLD`` + 6 x ``STEP`` divided periods after the
droop falls. A droop during the release returns the slice to level 7 as in
the attack. ``STEP`` is at least 8, so every level removes at least one
edge. ``HOLD`` and ``STEP`` count divided periods, so their time scales with
the divider.

``HOLD`` and ``STEP`` reach the slices through synchronizers and are taken
only from two equal samples, like the divider value. Clearing ``EN`` ends
the attack and the slice releases as if the droop had fallen in that cycle.
While a slice is stopped no divided period passes, so its level and release
count hold until it runs again.

Each level lasts exactly ``STEP`` divided periods (``HOLD`` for level 7
after the droop falls), give or take one divided period for the
synchronizer, and no level is skipped.

Throttle, stop and mux switch
-----------------------------

- The thermal throttle is level 7. The slice runs the deepest of the
  throttle's level, the droop's level and its cluster's cap level, so a
  throttle during a release removes every other edge at once, and the
  release goes on under it. The droop release ends at the cap level.
- A stop (clock-stop handshake or ``gated``) takes priority over both, and
  the first pulse after a restart always passes, as without droop.
- No edge is removed from the time a mux switch request is seen in the
  divider's clock until the first edge on the new source has passed,
  because the switch gap already stretches that cycle. The pattern then
  restarts with a pass at the level it had. This holds for every switch:
  CLK_CFG, the COMPUTE ping-pong move of a DVFS transition, a failover and
  the boot and cold-reset moves.

Stretching flag
---------------

Each COMPUTE slice's flag passes a two-flop synchronizer into ``sys_clk``.
``DROOP_STAT.STRETCHING[n]`` is the OR of the CLn_CORE and CLn_MEM flags.
The flag is high only while the droop level is deeper than the cap level
that the slice has taken, so under a cap alone it reads 0.

Events, counts and the stuck error
----------------------------------

shp_droop has its own pulse catcher on each ``droop_i``, synchronized into
``sys_clk``. While CLn is NORMAL (``pd_state``), each caught rising edge
adds 1 to ``DROOP_CNT[n]``, which saturates at 0xFFFF, and raises the DROOP
interrupt cause when ``DROOP_CTRL.EVT_IE`` is set. Outside NORMAL the
detector is ignored: no count, no interrupt and no stuck timer. A write to
``DROOP_CNT[n]`` clears it, and an event in the same cycle as the write
leaves the count at 1.

A detector whose synchronized level stays high while CLn is NORMAL sets
``DROOP_ERR.STUCK[n]`` and the DROOP cause once the level has been high for
more than ``DROOP_LIMIT`` microseconds, counted on the microsecond tick. The
bit is set between ``DROOP_LIMIT`` and ``DROOP_LIMIT`` + 1 microseconds
after the later of the level's rise and the cluster's entry to NORMAL, and
once per high period: the timer restarts only when the level falls or the
cluster leaves NORMAL. Stretching goes on, because a real droop may be
long. Firmware gives the rate back by clearing ``EN``.

``DROOP_STAT.LEVEL[n]`` is the synchronized detector output.

Meter mask
----------

Stretching lowers the average rate of a cluster clock, so shp_droop masks
the meters of CLn_CORE and CLn_MEM (only CL0_CORE and CL7_CORE are
metered). A meter window is not judged if it overlaps the time from a
caught droop edge to a fixed number of ``sys_clk`` cycles later, or any time
the cluster's stretching flag is high. The fixed time is longer than the
attack bound at the slowest legal source and divider plus the flag's
synchronizer delay, so a droop that a slice catches is masked until its
flag holds the mask. Its length is given with the shp_droop ports below.

Registers and reset
-------------------

The registers are listed in the register map: ``DROOP_CTRL``,
``DROOP_LIMIT``, ``DROOP_STAT``, ``DROOP_ERR``, ``DROOP_MARGIN[n]`` and
``DROOP_CNT[n]``, with lock group 5 and interrupt cause 11. Under the lock,
firmware can still clear an ``EN`` bit, ``DROOP_CNT`` and ``DROOP_ERR``, so
it can always give the rate back from a stuck detector.

The slice parts are reset by ``aon_rst_n`` like the divider, and shp_droop
and its registers by ``core_rst_n``. A warm reset therefore reaches neither,
and the protection runs through it. A cold reset returns the registers to
their reset values, so ``EN`` clears and every slice releases with the reset
``HOLD`` and ``STEP``.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - droop while throttled
     - the deeper level runs, so the pattern stays at level 7; the release
       continues under the throttle and shows once it ends
   * - droop while the slice is stopped
     - nothing is removed while stopped; the first pulse after the restart
       passes, then the slice runs the level it holds
   * - droop during a mux switch (CLK_CFG, COMPUTE raise or lower, failover)
     - no edge removed from the switch request until the first edge on the
       new source; the pattern restarts with a pass
   * - droop after a failover
     - stretching applies on the failover source as on any source
   * - droop during a cluster power-down
     - counted while the cluster is still NORMAL; the slice stretches until
       its clock stop; after isolation the clamp holds ``droop_i`` low
   * - droop during a cluster power-up
     - not counted before NORMAL; the slices stretch as soon as they run
   * - warm reset in mid-stretch
     - no effect on the stretch, the counts or the registers
   * - cold reset in mid-stretch
     - registers reset, ``EN`` clears, the slices release with the reset
       ``HOLD`` and ``STEP``; counts and errors are 0
   * - ``EN`` cleared in mid-stretch
     - the release starts as if the droop fell in that cycle
   * - ``EN`` set while ``droop_i`` is high
     - the attack starts as if the droop rose then
   * - ``HOLD`` or ``STEP`` written in mid-stretch
     - the running level ends after either the old or the new count (the
       order with the synchronizer is free); every later level uses the new
       value
   * - ``DROOP_MARGIN`` written in mid-stretch, or a threshold move during
       a droop
     - the threshold moves; the slices follow ``droop_i`` whatever moved it
   * - ``droop_i`` pulse while the threshold moves (its bits can reach the
       detector at different times in an OPP step, a thermal cap or an AVS
       trim step)
     - a droop like any other. It is caught, counted in ``DROOP_CNT`` while
       the cluster is NORMAL, and stretched. This costs rate but never
       shortens a cycle
   * - ``DROOP_CNT`` write and a counted event in one cycle
     - the count is 1
   * - ``DROOP_ERR`` clear while the detector is still stuck
     - the bit stays clear until the level falls and stays high again for
       longer than the limit

Targets
-------

These are the project's own targets for this feature.

- From D + 2 undivided periods after ``droop_i[n]`` rises, no two divided
  edges in a row pass on CLn_CORE and CLn_MEM, at every divider and phase
  and from every release level, except across a mux switch as stated above.
- Each release level lasts exactly ``STEP`` divided periods (``HOLD`` for
  level 7 after the droop falls), give or take the synchronizer's
  uncertainty, and no level is skipped.
- With ``EN`` clear, or with no droop and no throttle, no edge is removed
  beyond the cap level.
- Every earlier target holds with droop enabled and idle. The COMPUTE raise
  keeps its limit of 4 slow-clock periods on clock gaps with a droop landing
  in the switch, and the critical sample reaches the throttle within 16
  cycles.

shp_droop
---------

shp_droop runs on ``sys_clk`` and is reset by ``core_rst_n``. Each cluster
has a pulse catcher cell on ``droop_i[n]``, and the catcher's synchronized
output is the level that the unit counts, times and reports as
``DROOP_STAT.LEVEL``. Every output is a register except
``stat_o.stretching``, which is ``stretch_i`` itself, and ``stat_o.level``,
which is the catcher output.

.. list-table:: shp_droop
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``us_tick_i``
     - in
     - microsecond tick in ``sys_clk``
   * - ``cfg_i``
     - in
     - ``droop_cfg_t`` from shp_regs; ``cnt_clr[n]`` is high for one cycle
       on a write of ``DROOP_CNT[n]``
   * - ``stat_o``
     - out
     - ``droop_stat_t`` to shp_regs; ``stuck_evt[n]`` and ``irq_evt`` are
       one-cycle events
   * - ``pd_state_i``
     - in
     - ``pd_state_e`` of every domain, of which CL0 to CL7 are read
   * - ``rail_code_i``
     - in
     - ``compute_code_o`` of shp_dvfs
   * - ``droop_i``
     - in
     - detector outputs of the top, asynchronous
   * - ``droop_en_o``, ``droop_thresh_o``
     - out
     - detector port of the top
   * - ``slice_cfg_o``
     - out
     - ``EN``, ``HOLD`` and ``STEP`` to shp_clkgen
   * - ``stretch_i``
     - in
     - ``stretch_o`` of shp_clkgen
   * - ``mon_mask_o``
     - out
     - meter mask to ``droop_mask_i`` of shp_clkmon, bits CLn_CORE and
       CLn_MEM of every cluster, 0 elsewhere

Latency
~~~~~~~

E1 is the first ``sys_clk`` edge after ``droop_i[n]`` rises. Where the
first synchronizer flop misses the rise, every figure below is one edge
later.

.. list-table::
   :header-rows: 1

   * - Output
     - Changes on
   * - ``stat_o.level[n]``
     - E2
   * - ``stat_o.count[n]`` (``DROOP_CNT[n]``)
     - E3
   * - ``stat_o.irq_evt``, high for one cycle
     - E3
   * - ``mon_mask_o``, caught-edge part
     - E3, and it falls 2048 edges later
   * - ``stat_o.stuck_evt[n]``, high for one cycle
     - the edge that samples the ``DROOP_LIMIT`` + 1-th tick of the timer
   * - ``mon_mask_o``, flag part
     - the edge after ``stretch_i[n]`` changes
   * - ``droop_thresh_o``, ``droop_en_o`` and ``slice_cfg_o``
     - the edge after ``rail_code_i`` or ``cfg_i`` changes

A droop is therefore counted, and its interrupt event raised, 2 to 3
``sys_clk`` cycles after it rises. The NORMAL check uses ``pd_state_i`` of
the cycle before E3, and a ``cnt_clr[n]`` in that cycle leaves the count
at 1.

The stuck timer counts the ticks that find the level high and CLn NORMAL,
and it restarts at 0 in every cycle in which either is false. STUCK is
raised by the tick that finds ``DROOP_LIMIT`` ticks already counted, once
per run of the timer. The first tick can come in the first cycle of the
run, so STUCK follows the later of E2 and the entry to NORMAL by
``DROOP_LIMIT`` to ``DROOP_LIMIT`` + 1 microseconds. The timer saturates at
0xFFFF, so the largest limit still fires. A limit of 0, which shp_regs
refuses, fires on the first tick.

The catcher holds an edge until its synchronized copy has been seen for a
cycle, and it clears only with the detector low. Two rises of ``droop_i``
are therefore counted twice when the second comes more than 5 cycles after
the first and more than 2 cycles after the fall between them. Closer rises
can be counted once. A droop shorter than a cycle holds LEVEL high for 4
cycles. A detector that is high when ``core_rst_n`` is released is counted
as a droop that rose then.

Meter mask length
~~~~~~~~~~~~~~~~~

The caught-edge part of the mask lasts 2048 ``sys_clk`` cycles, 4.55 µs at
450 MHz. It must last until the slice's stretching flag holds the mask.
The slowest legal source of a COMPUTE slice is RO/64 of a 1 GHz RO, with a
64 ns period, while the reference gives 10 ns. At a divider of 64 the
attack bound is 66 periods, 4224 ns or 1901 cycles at 450 MHz. The flag's
two-flop synchronizer adds at most 3 cycles, so the flag holds the mask no
later than 1904 cycles after ``droop_i`` rises, and the caught-edge part,
which starts at E3, covers that with 144 cycles to spare. A slower
``sys_clk`` only lengthens the mask.

Note that the mask reaches ``sys_clk`` 2 to 3 cycles after ``droop_i``
rises, while a slice on a 450 MHz source can remove its first edge within
2 undivided periods. Such an edge falls in at most one judged window, and
a single out-of-range window never fails a meter, because a range failure
needs two in a row and the masked window after it clears the history.

Reset
~~~~~

``core_rst_n`` clears every count, timer, event and mask and drives
``droop_en_o`` and ``droop_thresh_o`` to 0. ``slice_cfg_o`` resets to
``EN`` 0 with the reset ``HOLD`` and ``STEP`` (16 each), the values that the
registers take in the same reset. The catchers are emptied while the reset
is asserted and LEVEL reads 0. A warm reset does not reach the unit.

The unit's concurrent assertions check that a threshold never exceeds the
rail code minus the margin (saturating at 0), that a count changes only by
one step up or on a clear, that no count changes outside NORMAL, and that
STUCK comes only after the limit.

Activity-based power capping (shp_pcap)
=======================================

The COMPUTE rail is shared, so its OPP and voltage are chip-wide, but the
power that a cluster draws follows its own workload. Each cluster counts its
activity, the PRCM turns the count into an estimate of the cluster's dynamic
power at the running OPP, and a cluster whose estimate is over its budget is
slowed on its own with the edge-removal patterns of its two COMPUTE slices
(CLn_CORE and CLn_MEM). The cap is a slow loop, one decision per sample
period of microseconds. It runs beside the throttle and the droop
stretching and never makes either of them lighter. It changes no OPP.
Firmware reads ``PCAP_ERR.CEILING`` and lowers the OPP if it wants.

shp_pcap runs on ``sys_clk`` and is reset by ``core_rst_n``. It drives the
activity ports, keeps the estimate, the cap level and the release run of
every cluster, and sends the levels to shp_clkgen and shp_clkmon.

Activity port
-------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Meaning
   * - ``act_req_o``
     - out
     - 8
     - sys_clk
     - four-phase request per cluster
   * - ``act_ack_i``
     - in
     - 8
     - async (CLn_CORE)
     - answer, held high until the request falls
   * - ``act_cnt_i``
     - in
     - 8 x 24
     - CLn_CORE
     - activity units in the closed window, held while ``act_ack_i`` is
       high

The port is a four-phase handshake with held data, like the CPM port of
AVS. ``act_req_o[n]`` is a ``sys_clk`` flop. The ack passes a two-flop
synchronizer, and the count is captured in the first cycle in which the
synchronized ack reads 1. The request falls at the edge that captures the
count. A request is raised only while the synchronized ack reads 0, so a
handshake is open from the rise of the request until the synchronized ack
reads 0 again. An ack that rises while the request is low is not taken,
but it holds the handshake open. The isolation clamp of ``act_ack_i`` is 0,
so a cluster that is off never answers.

The cluster counts activity units (weighted events, at most 16 per
CLn_CORE cycle) and closes its window at the rising edge of the request as
seen in its own clock, not when it answers. A window therefore runs from
one request edge to the next whatever the handshake's latency. The count is
the number of units in the closed window and saturates at 2^24 - 1. A
cluster reset restarts the window. A cluster that leaves reset while the
request is high treats the request as a rising edge and answers it, with
the count since its reset.

Samples
-------

A period counter counts microsecond ticks from the release of
``core_rst_n`` and makes a sample tick on the tick that brings it to
``PCAP_CTRL.PERIOD``, then restarts from 0. The tick is common to every
cluster. A ``PERIOD`` write acts at once, and a counter already at or above
the new value makes its sample tick on the next microsecond tick. A write
that changes ``PERIOD`` leaves every open window unjudged, because none of
them lasts one period any more.

At a sample tick, cluster n is eligible when ``PCAP_CTRL.EN[n]`` is 1, CLn
is NORMAL (``pd_state``), its clocks run (``clk_running`` of CLn in
shp_clkgen, which is 0 while they are stopped for IDLE or a clock-stop
handshake) and its core reset is released. For each eligible cluster:

- if its handshake is closed, the request rises at the tick;
- if its handshake is still open, the tick is skipped for that cluster and
  sets ``PCAP_ERR.OVERRUN[n]``. The period is then too short for the
  cluster's clock, and firmware lengthens it.

A cluster that is not eligible is not sampled and sets no error. A request
that is up when the cluster's clocks stop or its reset asserts stays up,
because a four-phase request cannot be withdrawn.

A request that has not been answered after ``PCAP_CTRL.TIMEOUT``
microseconds sets ``PCAP_ERR.TIMEOUT[n]``. The timeout counts the
microsecond ticks after the rise of the request that find the request
still up, the cluster's clocks running and its reset released. It expires
on the tick that brings the count to ``TIMEOUT``, unless the answer is
captured in that cycle. The tick that raised the request is not counted,
so with the clocks running throughout the error comes ``TIMEOUT``
microseconds after that tick. The count holds while the clocks are stopped
or the reset is asserted and starts from 0 with each request. TIMEOUT is
set once per request. The request stays up after a timeout, and a late
answer is taken like any other. Until it comes, every tick at which the
cluster is eligible is skipped with OVERRUN.

Judged windows
--------------

The answer to the request of tick i carries the count of the window from
tick i - 1 to tick i. Only a clean window of exactly one period is judged.
The cycle of a sample tick belongs to both windows that meet there. The
window is judged when all of these hold:

- the requests of ticks i - 1 and i both rose, so no tick was skipped or
  found the cluster not eligible between them;
- from tick i - 1 to tick i, both ticks included, the cluster was eligible
  in every cycle (``EN`` set, NORMAL, clocks running, reset released), no
  COMPUTE transition ran (``compute_busy`` stayed 0), ``PERIOD`` did not
  change and the cluster's cap level did not change;
- while the request of tick i was up, the cluster stayed NORMAL with its
  clocks running and its reset released;
- from tick i until the decision, ``EN`` stayed set, the cluster did not
  enter POWEROFF or FAULT and its cap level did not change.

Every other answer only opens the next window and takes no decision. This
covers the first answer after ``EN`` is set, after a core reset, after a
return to NORMAL or a clock restart, after a skipped tick, and the window
in which a new level landed. A decision that loses its judgement in the
pipeline is dropped, CEILING included.

Estimate
--------

Every captured answer gives an estimate

  E = ``act_cnt_i[n]`` x ``PCAP_ENERGY[opp]``

where opp is the running OPP of the COMPUTE rail (``OPP_STAT[0].CUR``) and
``PCAP_ENERGY[e]`` is an 8-bit energy per activity unit for COMPUTE entry
e, at nominal voltage. E is 32 bits wide and exact. It is
compared with the cluster's 32-bit ``PCAP_BUDGET[n]``, which firmware gives
in the same units per sample period. Leakage is not estimated, because
stretching does not change it, so the budget is a dynamic-power budget. A
negative AVS trim makes the estimate a little high, which errs on the safe
side. ``PCAP_EST[n]`` shows E of the last captured answer, judged or not.

The settings are read at three points of a sample, and a write applies to
every sample that reaches the point after the write has reached shp_pcap:

- opp and its ``PCAP_ENERGY`` entry in the cycle before the tick that
  raised the request, where a judged window has had no COMPUTE transition;
- ``PCAP_BUDGET[n]`` and ``HYST`` in the cycle the answer enters the
  estimate pipeline (the select stage of the latency table below);
- ``RELEASE_COUNT`` in the cycle the release test result is applied.

Decision
--------

A judged window at level k is decided as follows.

- **Over budget.** E > ``PCAP_BUDGET[n]``: at k below 7 the level becomes
  k + 1 at once. At level 7 the level stays and ``PCAP_ERR.CEILING[n]`` is
  set, because only a lower OPP can help then.
- **Release test.** Otherwise, at k of 1 or more, the estimate scaled to
  level k - 1 must be below the budget less a hysteresis band:

    E x c(k) < (B - (B >> ``HYST``)) x (c(k) - 1)

  where B is ``PCAP_BUDGET[n]``, c(1) = 8 and c(k) = (9 - k)^2 for k of 2
  or more. The test is exact. It is evaluated as (B' - E) x c(k) > B',
  with B' = B - (B >> ``HYST``) and one constant multiply, and it fails
  whenever E is at or above B'. A window passes the test only when it also
  saw no throttle and no stretching (below). A window that passes adds one
  to the release run. When the run reaches ``RELEASE_COUNT`` the level
  becomes k - 1.
- At level 0 and not over budget nothing changes.

The release run restarts at 0 on every level change, whatever its cause,
and on every judged window that does not pass the release test. It is held
at 0 while ``EN`` is clear. Answers that are not judged leave it as it is.

A window in which ``throttle_i`` was 1, or the cluster's stretching flag
(``stretch_i[n]``) was 1, in any cycle from tick i - 1 to tick i can make
the level deeper but never passes the release test, because the removed
edges lowered its count. It therefore restarts the run.

The release predicts the estimate at the lighter level, so that the level
settles instead of wandering. Level k keeps 8 - k divided edges of every
9 - k. For k of 2 or more, moving from k to k - 1 multiplies the rate by
(9 - k)^2 / ((10 - k)(8 - k)). Level 1 differs because level 0 removes no
edge. Its lighter rate is 8/7 of its own and not 64/63. The factor is
c(k) / (c(k) - 1):

.. list-table::
   :header-rows: 1

   * - Level k
     - Edges kept
     - c(k)
     - c(k) - 1
   * - 1
     - 7 of 8
     - 8
     - 7
   * - 2
     - 6 of 7
     - 49
     - 48
   * - 3
     - 5 of 6
     - 36
     - 35
   * - 4
     - 4 of 5
     - 25
     - 24
   * - 5
     - 3 of 4
     - 16
     - 15
   * - 6
     - 2 of 3
     - 9
     - 8
   * - 7
     - 1 of 2
     - 4
     - 3

The band set by ``HYST`` is there for the count's jitter of about one
divided edge per window. Firmware picks ``HYST`` so that B >> ``HYST`` is
larger than the estimate of the activity in one divided period, and the
level then settles on one value or two adjacent ones.

Cap levels
----------

Levels 0 to 7 are the stretch levels of the droop section: level k removes
one divided edge of every 9 - k, level 7 removes every other edge and
level 0 none. ``cap_level_o[n]`` is a 3-bit register per cluster. It goes
to the CLn_CORE slice (slice 1 + n) and the CLn_MEM slice (slice 9 + n) of
shp_clkgen and to shp_clkmon. It moves by one level at a time, except for
the drop to 0 below. How a slice takes the level and runs it beside the
throttle and the droop is stated under Cap level in `Clock generator
(shp_clkgen)`_. The stretching flag of a slice means that its droop level
is deeper than the cap level the slice has taken, so the cap alone never
raises it. ``DROOP_STAT.STRETCHING``, the droop meter mask and the release
test above all read this flag.

A capped cluster clock runs below its rate for as long as the cap holds,
which can be hours, so the meters of CL0_CORE and CL7_CORE keep their loss
and range checks while capped, judged against the cap pattern's rate as
stated in `Clock monitor (shp_clkmon)`_.

Mode changes
------------

.. list-table::
   :header-rows: 1

   * - event
     - level and release run
   * - CLn enters QUIESCE or CLK_STOP, or its clocks stop for IDLE
     - kept; no sample while not eligible, so a deny, a cancelled
       power-down or an aborted mode entry that returns CLn to NORMAL finds
       it still capped
   * - CLn enters POWEROFF or FAULT
     - both 0 on the edge that samples the new state, and held at 0 until
       CLn is NORMAL again; samples resume then
   * - ``PCAP_CTRL.EN[n]`` cleared
     - no more samples and the run held at 0; at every sample tick after
       the clear the level becomes one lighter until it is 0, so a capped
       cluster does not come back to full rate in one step; a tick is
       skipped when the level changed in a cycle after the previous sample
       tick
   * - ``PCAP_CTRL.EN[n]`` set again
     - the step-down stops at the level reached; the first answer only
       opens a window
   * - warm reset
     - kept, and the cap keeps running; CLn is not sampled while its core
       reset is asserted, and its first answer after the release is not
       judged
   * - cold reset
     - every level and run 0, ``act_req_o`` low

An answer captured while ``EN`` is clear closes its handshake and updates
``PCAP_EST`` but takes no decision.

A cluster's level changes at most once per sample period, except for the
drop to 0 on entering POWEROFF or FAULT, which can follow a step by any
time because the cluster's clocks are stopped then. Between two other
changes of ``cap_level_o[n]`` there is a sample tick, in the cycle of the
first change or in a later cycle before that of the second. The ``EN``
step-down keeps to this by skipping a tick when the level changed in a
cycle after the previous sample tick, so a level that a decision set just
before the clear is held for one more period.

Registers
---------

The registers are listed in the register map: ``PCAP_CTRL``, ``PCAP_ERR``,
``PCAP_ENERGY[e]``, ``PCAP_BUDGET[n]``, ``PCAP_STAT[n]`` and
``PCAP_EST[n]``, with lock group 6 and interrupt cause 12. The lock covers
every PCAP register but ``PCAP_ERR``. Unlike the droop lock it also covers
the ``EN`` bits, because a locked chip relies on the cap for its power
limit and software must not be able to turn it off. A warm reset does not
reach the registers.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - ``EN[n]`` cleared in the cycle of a sample tick
     - shp_pcap sees the register in the cycle after the write; a tick that
       still sees ``EN`` set raises the request, whose answer closes the
       handshake and takes no decision; the step-down starts at the first
       tick that sees ``EN`` clear
   * - ``EN[n]`` clear reaching shp_pcap after a decision changed the
       level, before the next sample tick
     - that tick is skipped and the step-down starts at the tick after it,
       so the new level lasts at least one period
   * - ``PCAP_BUDGET``, ``PCAP_ENERGY``, ``HYST`` or ``RELEASE_COUNT``
       written while a sample is in flight
     - each value is used by the samples that read it after the write
       reaches shp_pcap, at the points stated under Estimate, so a budget
       written after a tick can apply to the answer of that tick
   * - ``PERIOD`` or ``TIMEOUT`` written
     - acts at once on the period counter and the running timeouts; a
       changed ``PERIOD`` leaves every open window unjudged
   * - ack edge meeting the timeout
     - a timeout expires only on a tick that finds the synchronized ack 0;
       an answer seen in that cycle is captured with no error; an answer
       after the timeout is captured normally
   * - sample tick meeting an open handshake
     - the tick is skipped with OVERRUN (if the cluster is eligible); this
       includes the cycle of the capture and the cycles until the
       synchronized ack reads 0; the next answer is not judged
   * - POWEROFF or FAULT entry, ``EN`` clear or a level change meeting a
       decision in the pipeline
     - the decision is dropped; POWEROFF or FAULT takes the level and run
       to 0
   * - a judged decision at level 7 and over budget
     - CEILING is set once per such window; the level stays 7
   * - cap level change meeting a droop, the throttle or a stop
     - the slice runs the deepest level; a droop release ends at the new
       cap level; a stop still takes priority
   * - cap level change during a mux switch
     - no edge removed until the first edge on the new source; the pattern
       then restarts with a pass at the new level
   * - ``PCAP_ERR`` clear meeting an error event of the same bit
     - the event wins and the bit stays set
   * - cold reset in mid-handshake
     - ``act_req_o`` falls with the reset; the cluster drops its ack when
       it sees the request low, and a tick that still finds the
       synchronized ack high is skipped with OVERRUN

Latency
-------

A0 is the ack edge at the port and A1 the first ``sys_clk`` edge after it.
There are two estimate pipelines, one for clusters 0 to 3 and one for
clusters 4 to 7, and each serves its four clusters in turn. A captured
answer waits at its port until its pipeline takes it, and in each cycle a
pipeline takes the waiting answer of its lowest cluster index. An answer
therefore waits w cycles, where w is the number of lower clusters of the
same pipeline whose answers wait before it (0 to 3).

.. list-table::
   :header-rows: 1

   * - stage
     - ``sys_clk`` edges
     - what changes
   * - ack synchronizer
     - A1, A2
     - synchronized ack reads 1 after A2
   * - capture
     - A3
     - count and window flags captured, ``act_req_o`` falls
   * - select
     - A4 + w
     - ``PCAP_BUDGET[n]`` and ``HYST`` read, the product as a sum and a
       carry
   * - estimate
     - A5 + w
     - E, and the bound B - (B >> ``HYST``)
   * - compare
     - A6 + w
     - E against the budget, the bound less E; ``stat_o.estimate[n]``
       (``PCAP_EST``)
   * - deeper level
     - A7 + w
     - over budget: ``cap_level_o[n]``, ``stat_o.cl[n].level`` and
       ``run``, ``err_evt[n].ceiling``; otherwise the bound less E times
       c(k), held as a sum and a carry
   * - scale
     - A8 + w
     - the sum and the carry added
   * - release test
     - A9 + w
     - the scaled margin against the bound
   * - release
     - A10 + w
     - ``RELEASE_COUNT`` read; ``cap_level_o[n]``, ``stat_o.cl[n].level``
       and ``run`` after the release test

Every figure is one edge later where the first synchronizer flop misses
the ack edge. The level of an over-budget answer therefore leaves shp_pcap
at most 8 cycles after A0 when no other answer of its pipeline waits, and
at most 11 cycles after A0 when all eight clusters answer in one cycle.
The target below allows 16 ``sys_clk`` cycles plus 4 undivided periods,
and a slice takes up to one undivided period to its first sampling edge
and 4 more after it. With the slowest source of a COMPUTE slice (the
100 MHz reference, 4.5 ``sys_clk`` cycles) the level must therefore leave
shp_pcap within 11 cycles of A0.

shp_clkgen and shp_clkmon take ``cap_level_o`` without a further register.
The slices of the cluster run the new level from edge C1 + 4 of their
undivided clock, as stated under Cap level in `Clock generator
(shp_clkgen)`_.

Other outputs:

.. list-table::
   :header-rows: 1

   * - output
     - changes on
   * - ``act_req_o[n]``, rising
     - the edge that samples the sample tick
   * - ``err_evt[n].overrun``, one cycle
     - the edge that samples the skipped sample tick
   * - ``err_evt[n].timeout``, one cycle
     - the edge that samples the microsecond tick that expires the timeout
   * - ``stat_o.cl[n].busy``
     - the edge on which ``act_req_o`` or the synchronized ack changes
   * - ``cap_level_o[n]``, ``EN`` step-down
     - the edge that samples the sample tick
   * - ``cap_level_o[n]``, POWEROFF or FAULT
     - the edge after ``pd_state_i`` enters the state

PCAP_ERR, IRQ_STATUS and ``irq_o`` follow an error event as stated in
`Events and interrupts`_.

Reset
-----

``core_rst_n`` clears every level, run, estimate, window flag, timeout and
the period counter, and drives ``act_req_o`` to 0. The registers return to
their reset values in the same reset, so ``EN`` is 0 and the budgets are
0xFFFFFFFF, above any estimate. While the reset is asserted no request is
raised and no answer is taken. The first sample tick comes ``PERIOD``
microseconds after the release, by which time the ack synchronizers have
filled. A warm reset does not reach the unit or its registers.

Targets
-------

These are the project's own targets for this feature.

- From the ack edge at the port of an answer that puts a cluster over
  budget, the slices of that cluster run the deeper level from their first
  pattern decision after 16 ``sys_clk`` cycles plus 4 undivided periods.
- Closed loop, with a cluster that emits a fixed number of activity units
  per passed CLn_CORE edge: after a step of activity to above the budget,
  the estimate is within the budget from at most (2 x levels needed + 2)
  sample periods on. At steady activity the level then stays at one value,
  or moves between two adjacent values where the budget lies within the
  count's jitter of a level's estimate.
- With ``EN`` clear, or with every estimate below the budget, the cap
  removes no edge. Every earlier target holds with capping enabled and
  under budget, and the droop attack bound and the critical sample to
  throttle figure hold with a cap level running.

shp_pcap
--------

.. list-table:: shp_pcap
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``us_tick_i``
     - in
     - microsecond tick in ``sys_clk``
   * - ``cfg_i``
     - in
     - ``pcap_cfg_t`` from shp_regs
   * - ``stat_o``
     - out
     - ``pcap_stat_t`` to shp_regs; ``err_evt`` bits are one-cycle events
   * - ``pd_state_i``
     - in
     - ``pd_state_e`` of every domain, of which CL0 to CL7 are read
   * - ``clk_running_i``
     - in
     - ``clk_running_o`` of shp_clkgen, bits CL0 to CL7
   * - ``rst_released_i``
     - in
     - CLn_CORE reset released, per cluster, from the reset unit's status
   * - ``compute_opp_i``, ``compute_busy_i``
     - in
     - ``cur`` and ``busy`` of the COMPUTE rail in shp_dvfs
   * - ``throttle_i``
     - in
     - thermal throttle of the COMPUTE slices
   * - ``stretch_i``
     - in
     - ``stretch_o`` of shp_clkgen (droop level deeper than the cap level
       taken, OR of the two slices)
   * - ``act_req_o``, ``act_ack_i``, ``act_cnt_i``
     - 
     - activity ports of the top
   * - ``cap_level_o``
     - out
     - ``cap_level_vec_t`` to ``cap_level_i`` of shp_clkgen and
       shp_clkmon

The handshake logic of the activity port and of the CPM port of shp_avs is
one shared module.

Thermal monitor (shp_therm)
===========================

The thermal monitor reads eight temperature sensors, keeps a filtered value
and a warn and crit state per sensor, caps the OPP of the rails that a hot
sensor maps to, throttles the COMPUTE clocks on a crit and starts a hot
shutdown. Everything runs on sys_clk and is reset by ``core_rst_ni``. Sensor
codes are unsigned 12-bit values and every comparison is unsigned.

Channel pipeline
----------------

Edge E0 is the sys_clk edge that samples ``tsens_valid_i[s] = 1`` together
with ``tsens_code_i[s]``.

.. list-table::
   :header-rows: 1

   * - edge
     - stage
     - registered at that edge
   * - E0
     - capture
     - the raw code and a valid bit
   * - E1
     - range check and filter update
     - range result, new filtered value, raw code against crit and against
       the crit clear level; ``throttle_o`` for an in-range raw sample at or
       above crit
   * - E2
     - trip compare
     - warn, crit and fault state, ``throttle_o`` for a crit of the filtered
       value, ``hot_shutdown_o``, ``therm_rst_o``, ``cool_o``, event pulses
   * - E3
     - policy
     - ``cap_o``

A crit sample therefore raises ``throttle_o`` at E1, one sys_clk cycle
after the sampling edge. The raw compare, the range check and the OR over
the eight sensors fit between the capture flop and the throttle flop at
450 MHz. The capture flop stays, so the sensor ports see a plain register
input. That leaves 15 of the 16 cycles of the crit budget to shp_clkgen's
synchronizer and gate on the undivided source. A crit reached only through
the filtered value (a slow rise with a filter weight above 0) raises
``throttle_o`` at E2, and ``throttle_o`` and the crit state always fall
together.

Range and staleness
-------------------

A sample is in range when ``cfg_i.range_lo <= code <= cfg_i.range_hi``. A
sample out of range sets the sensor's range fault and is dropped: it does not
enter the filter and changes no trip state. The next sample in range clears
the range fault.

A counter per sensor counts ``us_tick_i`` pulses since the last valid sample
(in range or not). When it reaches ``cfg_i.stale_us`` the sensor is stale.
The next valid sample clears the stale state and restarts the counter. The
stale state therefore begins between ``stale_us - 1`` and ``stale_us``
microseconds after the last sample. ``stale_us = 0`` turns the check off.
The counter starts at reset, so a sensor that never reports becomes stale.

``stat_o.fault[s]`` is the range fault or the stale state. While a sensor is
faulty its warn and crit states and filtered value hold their last values.

Filter
------

The filter is first order with a power-of-two weight, with
``k = cfg_i.filter_shift`` (0..3):

``y = y + floor((x - y) / 2**k)``

where ``x`` is the in-range sample and the difference is a 13-bit signed
value shifted arithmetically. ``k = 0`` passes the sample. The first
in-range sample after reset loads ``y = x``. Because of the floor, a rising
input settles up to ``2**k - 1`` below a steady code and a falling input
settles on it. ``stat_o.temp[s]`` is ``y``.

Warn and crit with hysteresis
-----------------------------

Each sensor has ``cfg_i.trip[s] = {warn, crit, hyst}``. The clear level of a
trip is ``warn - hyst`` (and ``crit - hyst``), or 0 when ``hyst`` is larger
than the trip point, in which case the trip never clears. The clear levels
are registered from the configuration, so a new trip setting is used one
cycle after it is written. Only in-range samples update the state, at E2.

- warn is set when ``y >= warn`` and cleared when ``y < warn - hyst``.
- crit is set when ``x >= crit`` or ``y >= crit``, and cleared when both
  ``x < crit - hyst`` and ``y < crit - hyst``.
- otherwise each state holds.

Crit is taken on the raw sample as well as the filtered value, so that the
filter never delays a crit beyond the 16-cycle budget. One in-range sample
at or above crit is enough to start a hot shutdown.

``stat_o.warn_evt``, ``stat_o.crit_evt`` and
``stat_o.fault_evt`` are one-cycle pulses when any sensor's bit rises.

Cap policy
----------

A sensor is hot when its warn, crit or fault bit is set. ``cap_o[r]`` is
``cfg_i.cap[r]`` when any hot sensor ``s`` has ``cfg_i.map[s][r] = 1``, and 7
(no cap) otherwise. The cap is released when the last mapped sensor clears
with its hysteresis and its fault.

Throttle and hot shutdown
-------------------------

.. list-table::
   :header-rows: 1

   * - output
     - behaviour
   * - ``throttle_o``
     - level, 1 while any sensor is in crit, and from E1 of an in-range raw
       sample at or above crit
   * - ``cool_o``
     - level, 1 while every sensor is cool and no sample at or above crit is
       in the filter stage; registered at E2
   * - ``hot_shutdown_o``
     - level, set with the first crit and held until ``core_rst_ni``
   * - ``therm_rst_o``
     - one sys_clk cycle, the cycle ``hot_shutdown_o`` rises
   * - ``cap_o[r]``
     - level, as above

A sensor is cool when it has taken an in-range sample since reset, has no
fault, is not in crit, and both its last in-range sample and its filtered
value are below ``crit - hyst`` (the crit clear level, so a sensor with
``hyst`` above ``crit`` is never cool). shp_aon_ctl uses ``cool_o`` to end a
hot shutdown. ``hot_shutdown_o`` itself is held until ``core_rst_ni``.
