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
-----------------------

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
---------------------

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
     - watchdog reset request, a level of at least two ref_clk cycles
   * - ``dbg_rst_req_i``
     - in
     - 1
     - async
     - 
     - debugger reset request, a level of at least two ref_clk cycles
   * - ``wake_pin_i``
     - in
     - 1
     - async
     - 
     - wake pin; a rising edge is a wake event
   * - ``host_wake_i``
     - in
     - 1
     - async
     - 
     - host wake request; a rising edge is a wake event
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
     - byte address; bits 1:0 are ignored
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
     - 0
     - P-Channel PSTATE per cluster
   * - ``paccept_i``, ``pdeny_i``
     - in
     - 8 each
     - async
     - 
     - P-Channel responses
   * - ``pactive_i``
     - in
     - 8 x 4
     - async
     - 
     - P-Channel PACTIVE per cluster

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
------

The domain, clock and reset tables, the parent sets, the levels and the valid
power state rows are those of the architecture and are held as constants in
``rtl/pkg/shp_pkg.sv``. Domain ``d`` of index 0 to 23 is CL0..CL7, CL0_MEM..CL7_MEM,
NOC, MEMCTL, L2, HOST, MGMT, BOOTROM, DMA, PERIPH. Reset ``r`` below 24 belongs
to domain ``r``, and resets 24 to 31 are the cluster cores of CL0 to CL7.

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
