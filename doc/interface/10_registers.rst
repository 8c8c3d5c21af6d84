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

=========================== ===============================================
access                      PREADY
=========================== ===============================================
register file, read or write  fourth access cycle (3 wait states)
PD_REQ_SET, PD_REQ_CLR      two cycles after the scheduler answers
always-on window            two cycles after the window crossing completes
access refused with PSLVERR same as a register file access
=========================== ===============================================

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
- a write to a register of a locked group (see `Lock groups`_);
- a write whose value is refused (the *refused values* column of each
  register), listed together here:

  * CLK_CFG with a DIV outside 1 to 64, or a SRC that the slice's rail does
    not own (a slice may take RO, REF or its own rail's PLL, and COMPUTE
    slices may name PLL0 or PLL1);
  * FAILOVER_DIV or RO_DIV outside 1 to 64;
  * RUSH_LIMIT above 4 (the whole 32-bit word compared);
  * OPP_REQ above 7 (the whole 32-bit word compared);
  * MON_WINDOW or MON_LIMIT of a meter whose CLKMON_EN bit is 1;
  * RST_REQ with the value 3.

A read of an unmapped address returns PRDATA 0 with PSLVERR. A read of a WO
register returns 0 without error. A PD_REQ_SET or PD_REQ_CLR that the
scheduler rejects is not an error on the bus: the write completes normally
and PD_ERR reports the outcome.

Reset
~~~~~

PREADY is low while ``core_rst_n`` is asserted. A transfer whose access phase
begins during reset waits, and it is decoded and completed after release
like any other transfer. A reset asserted during a transfer abandons it. The
transfer starts again from the first step after release, so a master that
keeps PSEL and PENABLE high across a cold reset sees its access performed
once after the release.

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
write to any register of the group ends with PSLVERR and changes nothing.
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
===== ====== ========================================================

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
1     PD_ERR       a scheduler error event, a quiesce deny or a switch-ack timeout
2     LPI_ERR      an LPI handshake timeout
3     CLK_FAIL     a clock meter failure
4     DVFS_DONE    a rail finishing an OPP transition
5     DVFS_ERR     a rail aborting or refusing an OPP transition
6     THERM_WARN   a sensor entering warn
7     THERM_CRIT   a sensor entering crit
8     THERM_FAULT  a sensor fault (range or stale)
9     SYS_MODE     shp_aon_ctl resolving a SYS_MODE write (see the always-on notes)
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
                                                 [3] RST
0x008  IRQ_STATUS   W1C    0x0           -     [9:0] causes (table above)
0x00C  IRQ_ENABLE   RW     0x0           -     [9:0] enables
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
                                       [3] TIMEOUT W1C, [9:8] SRC RO, [20:16] DOMAIN RO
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

PD_ERR keeps the last event. DOMAIN is written by every error event and SRC
only by scheduler events (DEP, STATE and any DENY or TIMEOUT the scheduler
reports), because a deny or switch timeout raised by a domain controller has
no request source. When several domain controllers raise events in the same
cycle, DOMAIN takes the lowest domain index, and a scheduler event in that
cycle takes priority. SRC uses req_src_e (0 firmware, 1 boot, 2 system mode,
3 hot shutdown). A rejected PD_REQ_SET or PD_REQ_CLR shows as DEP or STATE
with SRC 0.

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
0x10C  RST_STAGE_CYCLES  RW     0x8       RST   [7:0] release extender length, cycles of
                                                each reset's own clock
0x140  SYS_MODE          RW     0x0       -     [1:0] sys_mode_e: 0 ACTIVE, 1 IDLE, 2 SLEEP,
                                                3 OFF
0x144  SYS_STAT          RO     0x0       -     [1:0] MODE in effect, [3:2] REQUESTED,
                                                [4] NOT_ENTERED, [8] BOOT_DONE
0x148  IDLE_MASK         RW     0x0       -     [23:0] domains quiesced in IDLE
0x14C  SLEEP_MASK        RW     0x0       -     [23:0] domains powered down in SLEEP
0x150  WAKE_EN           RW     0x1       -     [0] PIN, [1] HOST, [2] TIMER, [3] DEVICE
0x154  AON_TIMER         RW     0x0       -     [31:0] wake timer, counts down once per
                                                microsecond to 0
0x158  OTP_STAT          RO     0x0       -     [0] DONE, [1] CLOCK_ERR, [2] CLOCK_TIMEOUT,
                                                [3] LIST_ERR, [4] LIST_TIMEOUT, [5] BLANK,
                                                [6] DIV_INVALID, [7] LIST_REJECTED
0x15C  OTP_PDLIST        RO     0x0       -     [23:0] boot power-down list in use
0x160  RO_TRIM           RW     0x80      CLK   [7:0] ring oscillator trim code
0x164  RO_DIV            RW     0x20      CLK   [6:0] RO pre-divider, 1 to 64
====== ================= ====== ========= ===== ================================================

RO_TRIM and RO_DIV show their reset value only until the boot sequence has
applied the OTP values. RST_CAUSE has no reset value of its own, it reads the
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
0x380  MON_WINDOW[m]      RW     0x7D0        CLK   [15:0] window, ``ref_clk`` cycles;
                                                    m = 0..12, stride 16 (0x380..0x440)
0x384  MON_LIMIT[m]       RW     0xFFFF0000   CLK   [15:0] LO, [31:16] HI count limits
0x388  MON_COUNT[m]       RO     -            -     [15:0] last count, [16] FAIL, [17] LOST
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
                                                    [4r+3] REFUSED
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

Configuration outputs
---------------------

Every RW register outside the always-on window drives its unit directly from
its flops (``pd_cfg_o``, ``clk_cfg_o.failover_div``, ``mon_cfg_o``,
``dvfs_cfg_o``, ``therm_cfg_o``), so a new value reaches the unit in the cycle
after the write. Meter settings change only while the meter is disabled,
which the refused-value rule above enforces.
