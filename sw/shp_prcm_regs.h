#ifndef SHP_PRCM_REGS_H
#define SHP_PRCM_REGS_H

/* ACCESS TYPES
 * Every register is 32 bits. Writes need all four byte strobes.
 * W1C flags clear on 1, LOCK bits set on 1 and stay until a cold reset.
 */

/* GLOBAL */
#define SHP_PRCM_ID                     0x000u
#define SHP_PRCM_ID_VALUE               0x53480100u
#define SHP_PRCM_LOCK                   0x004u
#define SHP_PRCM_LOCK_CLK               (1u << 0)
#define SHP_PRCM_LOCK_DVFS              (1u << 1)
#define SHP_PRCM_LOCK_THERM             (1u << 2)
#define SHP_PRCM_LOCK_RST               (1u << 3)
#define SHP_PRCM_LOCK_AVS               (1u << 4)
#define SHP_PRCM_LOCK_DROOP             (1u << 5)
#define SHP_PRCM_LOCK_PCAP              (1u << 6)
#define SHP_PRCM_IRQ_STATUS             0x008u
#define SHP_PRCM_IRQ_ENABLE             0x00Cu
#define SHP_PRCM_IRQ_PD_DONE            (1u << 0)
#define SHP_PRCM_IRQ_PD_ERR             (1u << 1)
#define SHP_PRCM_IRQ_LPI_ERR            (1u << 2)
#define SHP_PRCM_IRQ_CLK_FAIL           (1u << 3)
#define SHP_PRCM_IRQ_DVFS_DONE          (1u << 4)
#define SHP_PRCM_IRQ_DVFS_ERR           (1u << 5)
#define SHP_PRCM_IRQ_THERM_WARN         (1u << 6)
#define SHP_PRCM_IRQ_THERM_CRIT         (1u << 7)
#define SHP_PRCM_IRQ_THERM_FAULT        (1u << 8)
#define SHP_PRCM_IRQ_SYS_MODE           (1u << 9)
#define SHP_PRCM_IRQ_AVS                (1u << 10)
#define SHP_PRCM_IRQ_DROOP              (1u << 11)
#define SHP_PRCM_IRQ_PCAP               (1u << 12)
#define SHP_PRCM_IRQ_ALL                0x1FFFu

/* DOMAINS (bit positions in every domain vector) */
#define SHP_PRCM_DOM_CL(n)              (n)
#define SHP_PRCM_DOM_CL_MEM(n)          (8u + (n))
#define SHP_PRCM_DOM_NOC                16u
#define SHP_PRCM_DOM_MEMCTL             17u
#define SHP_PRCM_DOM_L2                 18u
#define SHP_PRCM_DOM_HOST               19u
#define SHP_PRCM_DOM_MGMT               20u
#define SHP_PRCM_DOM_BOOTROM            21u
#define SHP_PRCM_DOM_DMA                22u
#define SHP_PRCM_DOM_PERIPH             23u
#define SHP_PRCM_DOM_COUNT              24u
#define SHP_PRCM_DOM_MASK               0x00FFFFFFu

/* POWER */
#define SHP_PRCM_PD_REQ_SET             0x040u
#define SHP_PRCM_PD_REQ_CLR             0x044u
#define SHP_PRCM_PD_TARGET              0x048u
#define SHP_PRCM_PD_ERR                 0x04Cu
#define SHP_PRCM_PD_ERR_DEP             (1u << 0)
#define SHP_PRCM_PD_ERR_STATE           (1u << 1)
#define SHP_PRCM_PD_ERR_DENY            (1u << 2)
#define SHP_PRCM_PD_ERR_TIMEOUT         (1u << 3)
#define SHP_PRCM_PD_ERR_CHAIN           (1u << 4)
#define SHP_PRCM_PD_ERR_TRIM            (1u << 5)
#define SHP_PRCM_PD_ERR_SRC_SHIFT       8u
#define SHP_PRCM_PD_ERR_SRC_MASK        (0x3u << 8)
#define SHP_PRCM_PD_ERR_DOMAIN_SHIFT    16u
#define SHP_PRCM_PD_ERR_DOMAIN_MASK     (0x1Fu << 16)
#define SHP_PRCM_PD_DONE                0x050u
#define SHP_PRCM_PD_FAULT               0x054u
#define SHP_PRCM_RUSH_LIMIT             0x058u
#define SHP_PRCM_RUSH_LIMIT_MAX         4u
#define SHP_PRCM_PWRGOOD_CNT            0x05Cu
#define SHP_PRCM_SW_TIMEOUT             0x060u
#define SHP_PRCM_DENY_BACKOFF           0x064u
#define SHP_PRCM_LPI_TIMEOUT            0x068u
#define SHP_PRCM_LPI_ERR                0x06Cu
#define SHP_PRCM_LPI_FORCED             0x070u
#define SHP_PRCM_RET_EN                 0x074u
#define SHP_PRCM_SRAM_OFF               0x078u
#define SHP_PRCM_PD_STAT(d)             (0x080u + 4u * (d))
#define SHP_PRCM_PD_STAT_STATE_SHIFT    0u
#define SHP_PRCM_PD_STAT_STATE_MASK     0xFu
#define SHP_PRCM_PD_STAT_TARGET         (1u << 8)

/* PD_STAT.STATE values */
#define SHP_PRCM_PD_OFF                 0u
#define SHP_PRCM_PD_TRICKLE             1u
#define SHP_PRCM_PD_MAIN                2u
#define SHP_PRCM_PD_WTGOOD              3u
#define SHP_PRCM_PD_ISO_OFF             4u
#define SHP_PRCM_PD_RESET               5u
#define SHP_PRCM_PD_RESTORE             6u
#define SHP_PRCM_PD_QEXIT               7u
#define SHP_PRCM_PD_NORMAL              8u
#define SHP_PRCM_PD_QUIESCE             9u
#define SHP_PRCM_PD_CLK_STOP            10u
#define SHP_PRCM_PD_ISO_EN              11u
#define SHP_PRCM_PD_SAVE                12u
#define SHP_PRCM_PD_POWEROFF            13u
#define SHP_PRCM_PD_FAULT_STATE         14u

/* Request sources in PD_ERR.SRC */
#define SHP_PRCM_SRC_FW                 0u
#define SHP_PRCM_SRC_BOOT               1u
#define SHP_PRCM_SRC_MODE               2u
#define SHP_PRCM_SRC_HOT                3u

/* ALWAYS-ON WINDOW (reached through a clock-domain crossing, slower to access) */
#define SHP_PRCM_RST_REQ                0x100u
#define SHP_PRCM_RST_REQ_COLD           1u
#define SHP_PRCM_RST_REQ_WARM           2u
#define SHP_PRCM_RST_CAUSE              0x104u
#define SHP_PRCM_RST_CAUSE_MASK         0x7u
#define SHP_PRCM_CAUSE_POR              0u
#define SHP_PRCM_CAUSE_BROWNOUT         1u
#define SHP_PRCM_CAUSE_WDOG             2u
#define SHP_PRCM_CAUSE_SW               3u
#define SHP_PRCM_CAUSE_DEBUG            4u
#define SHP_PRCM_CAUSE_THERMAL          5u
#define SHP_PRCM_RST_CFG                0x108u
#define SHP_PRCM_RST_CFG_WDOG_COLD      (1u << 0)
#define SHP_PRCM_RST_CFG_DBG_COLD       (1u << 1)
#define SHP_PRCM_RST_STAGE_CYCLES       0x10Cu
#define SHP_PRCM_RST_STAGE_CYCLES_MASK  0xFFu
#define SHP_PRCM_SYS_MODE               0x140u
#define SHP_PRCM_MODE_ACTIVE            0u
#define SHP_PRCM_MODE_IDLE              1u
#define SHP_PRCM_MODE_SLEEP             2u
#define SHP_PRCM_MODE_OFF               3u
#define SHP_PRCM_SYS_STAT               0x144u
#define SHP_PRCM_SYS_STAT_MODE_SHIFT    0u
#define SHP_PRCM_SYS_STAT_MODE_MASK     0x3u
#define SHP_PRCM_SYS_STAT_REQ_SHIFT     2u
#define SHP_PRCM_SYS_STAT_REQ_MASK      (0x3u << 2)
#define SHP_PRCM_SYS_STAT_ENTRY         (1u << 4)
#define SHP_PRCM_SYS_STAT_EXIT          (1u << 5)
#define SHP_PRCM_SYS_STAT_BOOT_DONE     (1u << 8)
#define SHP_PRCM_SYS_STAT_HOT           (1u << 9)
#define SHP_PRCM_SYS_STAT_ABORT_SHIFT   12u
#define SHP_PRCM_SYS_STAT_ABORT_MASK    (0x7u << 12)
#define SHP_PRCM_ABORT_NONE             0u
#define SHP_PRCM_ABORT_WAKE             1u
#define SHP_PRCM_ABORT_DENY             2u
#define SHP_PRCM_ABORT_REFUSED          3u
#define SHP_PRCM_ABORT_WARM             4u
#define SHP_PRCM_SYS_STAT_ABORT_DOMAIN_SHIFT 16u
#define SHP_PRCM_SYS_STAT_ABORT_DOMAIN_MASK  (0x1Fu << 16)
#define SHP_PRCM_IDLE_MASK              0x148u
#define SHP_PRCM_SLEEP_MASK             0x14Cu
#define SHP_PRCM_WAKE_EN                0x150u
#define SHP_PRCM_WAKE_EN_PIN            (1u << 0)
#define SHP_PRCM_WAKE_EN_HOST           (1u << 1)
#define SHP_PRCM_WAKE_EN_TIMER          (1u << 2)
#define SHP_PRCM_WAKE_EN_DEVICE         (1u << 3)
#define SHP_PRCM_WAKE_CAUSE_SHIFT       8u
#define SHP_PRCM_WAKE_CAUSE_MASK        (0xFu << 8)
#define SHP_PRCM_AON_TIMER              0x154u
#define SHP_PRCM_OTP_STAT               0x158u
#define SHP_PRCM_OTP_STAT_DONE          (1u << 0)
#define SHP_PRCM_OTP_STAT_CLOCK_ERR     (1u << 1)
#define SHP_PRCM_OTP_STAT_CLOCK_TIMEOUT (1u << 2)
#define SHP_PRCM_OTP_STAT_LIST_ERR      (1u << 3)
#define SHP_PRCM_OTP_STAT_LIST_TIMEOUT  (1u << 4)
#define SHP_PRCM_OTP_STAT_BLANK         (1u << 5)
#define SHP_PRCM_OTP_STAT_DIV_INVALID   (1u << 6)
#define SHP_PRCM_OTP_STAT_LIST_REJECTED (1u << 7)
#define SHP_PRCM_OTP_PDLIST             0x15Cu
#define SHP_PRCM_RO_TRIM                0x160u
#define SHP_PRCM_RO_TRIM_MASK           0xFFu
#define SHP_PRCM_RO_DIV                 0x164u
#define SHP_PRCM_RO_DIV_MASK            0x7Fu
#define SHP_PRCM_RO_DIV_MIN             4u      /* lower values are refused */
#define SHP_PRCM_RO_DIV_MAX             64u

/* CLOCKS */
#define SHP_PRCM_CLK_COUNT              40u
#define SHP_PRCM_CLK_CFG(c)             (0x200u + 4u * (c))
#define SHP_PRCM_CLK_STAT(c)            (0x2A0u + 4u * (c))
#define SHP_PRCM_CLK_SRC_SHIFT          0u
#define SHP_PRCM_CLK_SRC_MASK           0x7u
#define SHP_PRCM_CLK_DIV_SHIFT          8u
#define SHP_PRCM_CLK_DIV_MASK           (0x7Fu << 8)
#define SHP_PRCM_CLK_DIV_MAX            64u
#define SHP_PRCM_CLK_CFG_VALUE(src, div) \
  ((((unsigned)(src)) & 0x7u) | ((((unsigned)(div)) & 0x7Fu) << 8))
#define SHP_PRCM_CLK_STAT_BUSY          (1u << 16)
#define SHP_PRCM_CLK_STAT_FAILOVER      (1u << 17)
#define SHP_PRCM_CLK_STAT_PARKED        (1u << 18)
#define SHP_PRCM_CLK_STAT_GATED         (1u << 19)
#define SHP_PRCM_SRC_RO                 0u
#define SHP_PRCM_SRC_REF                1u
#define SHP_PRCM_SRC_PLL0               2u
#define SHP_PRCM_SRC_PLL1               3u
#define SHP_PRCM_SRC_PLL2               4u
#define SHP_PRCM_SRC_PLL3               5u
#define SHP_PRCM_FAILOVER_DIV           0x340u
#define SHP_PRCM_CLK_FAIL               0x344u
#define SHP_PRCM_CLK_FAIL_REF           (1u << 13)
#define SHP_PRCM_CLKMON_EN              0x348u
#define SHP_PRCM_METER_COUNT            13u
#define SHP_PRCM_MON_WINDOW(m)          (0x380u + 16u * (m))
#define SHP_PRCM_MON_LIMIT(m)           (0x384u + 16u * (m))
#define SHP_PRCM_MON_COUNT(m)           (0x388u + 16u * (m))
#define SHP_PRCM_MON_WINDOW_MAX_RO      4368u   /* meter 0, longer is refused */
#define SHP_PRCM_MON_WINDOW_MAX         14562u  /* meters 1 to 12, longer is refused */
#define SHP_PRCM_MON_COUNT_SATURATED    0xFFFFu
#define SHP_PRCM_LIMIT_LO_SHIFT         0u
#define SHP_PRCM_LIMIT_LO_MASK          0xFFFFu
#define SHP_PRCM_LIMIT_HI_SHIFT         16u
#define SHP_PRCM_LIMIT_HI_MASK          (0xFFFFu << 16)
#define SHP_PRCM_MON_COUNT_MASK         0xFFFFu
#define SHP_PRCM_MON_COUNT_FAIL         (1u << 16)
#define SHP_PRCM_MON_COUNT_LOST         (1u << 17)

/* DVFS */
#define SHP_PRCM_RAIL_COMPUTE           0u
#define SHP_PRCM_RAIL_NOC               1u
#define SHP_PRCM_RAIL_SOC               2u
#define SHP_PRCM_OPP_REQ(r)             (0x500u + 4u * (r))
#define SHP_PRCM_OPP_MAX                7u
#define SHP_PRCM_OPP_STAT(r)            (0x510u + 4u * (r))
#define SHP_PRCM_OPP_STAT_CUR_SHIFT     0u
#define SHP_PRCM_OPP_STAT_CUR_MASK      0x7u
#define SHP_PRCM_OPP_STAT_TARGET_SHIFT  4u
#define SHP_PRCM_OPP_STAT_TARGET_MASK   (0x7u << 4)
#define SHP_PRCM_OPP_STAT_BUSY          (1u << 8)
#define SHP_PRCM_OPP_STAT_ACTIVE_PLL    (1u << 9)
#define SHP_PRCM_DVFS_ERR               0x520u
#define SHP_PRCM_DVFS_ERR_LOCK_TIMEOUT(r) (1u << (4u * (r)))
#define SHP_PRCM_DVFS_ERR_LOCK_LOST(r)  (1u << (4u * (r) + 1u))
#define SHP_PRCM_DVFS_ERR_VREG_TIMEOUT(r) (1u << (4u * (r) + 2u))
#define SHP_PRCM_DVFS_ERR_REFUSED(r)    (1u << (4u * (r) + 3u))
#define SHP_PRCM_DVFS_ERR_SWITCH_TIMEOUT(r) (1u << (12u + (r)))
#define SHP_PRCM_DVFS_DONE              0x524u
#define SHP_PRCM_PLL_LOCK_TIMEOUT       0x528u
#define SHP_PRCM_VREG_TIMEOUT           0x52Cu
#define SHP_PRCM_OPP_ENTRY(r, e)        (0x600u + 0x80u * (r) + 0x10u * (e))
#define SHP_PRCM_OPP_VCODE(r, e)        (SHP_PRCM_OPP_ENTRY(r, e) + 0x0u)
#define SHP_PRCM_OPP_PLL(r, e)          (SHP_PRCM_OPP_ENTRY(r, e) + 0x4u)
#define SHP_PRCM_OPP_LIMIT(r, e)        (SHP_PRCM_OPP_ENTRY(r, e) + 0x8u)
#define SHP_PRCM_OPP_VCODE_MASK         0xFFu
#define SHP_PRCM_OPP_PLL_REFDIV_SHIFT   0u
#define SHP_PRCM_OPP_PLL_REFDIV_MASK    0x3Fu
#define SHP_PRCM_OPP_PLL_FBDIV_SHIFT    8u
#define SHP_PRCM_OPP_PLL_FBDIV_MASK     (0xFFFu << 8)
#define SHP_PRCM_OPP_PLL_POSTDIV_SHIFT  24u
#define SHP_PRCM_OPP_PLL_POSTDIV_MASK   (0x7u << 24)

/* THERMAL */
#define SHP_PRCM_SENSOR_COUNT           8u
#define SHP_PRCM_THERM_TRIP(s)          (0x800u + 4u * (s))
#define SHP_PRCM_TRIP_WARN_SHIFT        0u
#define SHP_PRCM_TRIP_WARN_MASK         0xFFFu
#define SHP_PRCM_TRIP_CRIT_SHIFT        12u
#define SHP_PRCM_TRIP_CRIT_MASK         (0xFFFu << 12)
#define SHP_PRCM_TRIP_HYST_SHIFT        24u
#define SHP_PRCM_TRIP_HYST_MASK         (0xFFu << 24)
#define SHP_PRCM_THERM_MAP              0x820u
#define SHP_PRCM_THERM_MAP_BIT(s, r)    (1u << (3u * (s) + (r)))
#define SHP_PRCM_THERM_CAP              0x824u
#define SHP_PRCM_THERM_CAP_SHIFT(r)     (4u * (r))
#define SHP_PRCM_THERM_CAP_MASK(r)      (0x7u << (4u * (r)))
#define SHP_PRCM_THERM_STAT             0x828u
#define SHP_PRCM_THERM_STAT_WARN_SHIFT  0u
#define SHP_PRCM_THERM_STAT_CRIT_SHIFT  8u
#define SHP_PRCM_THERM_STAT_FAULT_SHIFT 16u
#define SHP_PRCM_THERM_CFG              0x82Cu
#define SHP_PRCM_THERM_CFG_FILTER_MASK  0x3u
#define SHP_PRCM_THERM_RANGE            0x830u
#define SHP_PRCM_THERM_RANGE_LO_SHIFT   0u
#define SHP_PRCM_THERM_RANGE_LO_MASK    0xFFFu
#define SHP_PRCM_THERM_RANGE_HI_SHIFT   16u
#define SHP_PRCM_THERM_RANGE_HI_MASK    (0xFFFu << 16)
#define SHP_PRCM_THERM_STALE            0x834u
#define SHP_PRCM_THERM_TEMP(s)          (0x840u + 4u * (s))
#define SHP_PRCM_THERM_TEMP_MASK        0xFFFu

/* AVS (rails 0 COMPUTE and 1 NOC) */
#define SHP_PRCM_AVS_RAIL_COUNT         2u
#define SHP_PRCM_CPM_COUNT              10u
#define SHP_PRCM_AVS_CTRL(r)            (0x900u + 4u * (r))
#define SHP_PRCM_AVS_CTRL_EN            (1u << 0)
#define SHP_PRCM_AVS_CTRL_PERIOD_SHIFT  8u
#define SHP_PRCM_AVS_CTRL_PERIOD_MASK   (0xFFu << 8)
#define SHP_PRCM_AVS_CTRL_DOWN_COUNT_SHIFT 16u
#define SHP_PRCM_AVS_CTRL_DOWN_COUNT_MASK (0xFu << 16)
#define SHP_PRCM_AVS_CTRL_STEP_UP_SHIFT 24u
#define SHP_PRCM_AVS_CTRL_STEP_UP_MASK  (0x7u << 24)
#define SHP_PRCM_AVS_WIN(r)             (0x910u + 4u * (r))
#define SHP_PRCM_AVS_WIN_CRIT_SHIFT     0u
#define SHP_PRCM_AVS_WIN_CRIT_MASK      0xFFu
#define SHP_PRCM_AVS_WIN_LO_SHIFT       8u
#define SHP_PRCM_AVS_WIN_LO_MASK        (0xFFu << 8)
#define SHP_PRCM_AVS_WIN_HI_SHIFT       16u
#define SHP_PRCM_AVS_WIN_HI_MASK        (0xFFu << 16)
#define SHP_PRCM_AVS_LIMIT(r)           (0x920u + 4u * (r))
#define SHP_PRCM_AVS_LIMIT_MAX_DOWN_SHIFT 0u
#define SHP_PRCM_AVS_LIMIT_MAX_DOWN_MASK 0x1Fu
#define SHP_PRCM_AVS_LIMIT_MAX_UP_SHIFT 8u
#define SHP_PRCM_AVS_LIMIT_MAX_UP_MASK  (0x1Fu << 8)
#define SHP_PRCM_CPM_MASK               0x930u
#define SHP_PRCM_CPM_MASK_ALL           0x3FFu
#define SHP_PRCM_CPM_TIMEOUT            0x934u
#define SHP_PRCM_AVS_STAT(r)            (0x940u + 4u * (r))
#define SHP_PRCM_AVS_STAT_TRIM_SHIFT    0u
#define SHP_PRCM_AVS_STAT_TRIM_MASK     0x3Fu
#define SHP_PRCM_AVS_STAT_MARGIN_SHIFT  8u
#define SHP_PRCM_AVS_STAT_MARGIN_MASK   (0xFFu << 8)
#define SHP_PRCM_AVS_STAT_LIVE_SHIFT    16u
#define SHP_PRCM_AVS_STAT_LIVE_MASK     (0x3FFu << 16)
#define SHP_PRCM_AVS_STAT_BUSY          (1u << 28)
#define SHP_PRCM_AVS_STAT_HOLD          (1u << 29)
#define SHP_PRCM_AVS_ERR                0x950u
#define SHP_PRCM_AVS_ERR_CRIT(r)        (1u << (4u * (r)))
#define SHP_PRCM_AVS_ERR_CEILING(r)     (1u << (4u * (r) + 1u))
#define SHP_PRCM_AVS_ERR_CPM_TIMEOUT(r) (1u << (4u * (r) + 2u))
#define SHP_PRCM_AVS_ERR_VREG_TIMEOUT(r) (1u << (4u * (r) + 3u))

/* DROOP (clusters 0 to 7); any write of DROOP_CNT clears that count */
#define SHP_PRCM_DROOP_CLUSTER_COUNT    8u
#define SHP_PRCM_DROOP_CTRL             0xA00u
#define SHP_PRCM_DROOP_CTRL_EN(n)       (1u << (n))
#define SHP_PRCM_DROOP_CTRL_EN_MASK     0xFFu
#define SHP_PRCM_DROOP_CTRL_EVT_IE      (1u << 8)
#define SHP_PRCM_DROOP_CTRL_HOLD_SHIFT  16u
#define SHP_PRCM_DROOP_CTRL_HOLD_MASK   (0xFFu << 16)
#define SHP_PRCM_DROOP_CTRL_STEP_SHIFT  24u
#define SHP_PRCM_DROOP_CTRL_STEP_MASK   (0xFFu << 24)
#define SHP_PRCM_DROOP_STEP_MIN         8u      /* lower values are refused */
#define SHP_PRCM_DROOP_LIMIT            0xA04u
#define SHP_PRCM_DROOP_LIMIT_MASK       0xFFFFu /* microseconds, 0 is refused */
#define SHP_PRCM_DROOP_STAT             0xA08u
#define SHP_PRCM_DROOP_STAT_STRETCHING(n) (1u << (n))
#define SHP_PRCM_DROOP_STAT_LEVEL(n)    (1u << (8u + (n)))
#define SHP_PRCM_DROOP_ERR              0xA0Cu
#define SHP_PRCM_DROOP_ERR_STUCK(n)     (1u << (n))
#define SHP_PRCM_DROOP_MARGIN(n)        (0xA20u + 4u * (n))
#define SHP_PRCM_DROOP_MARGIN_MASK      0xFFu
#define SHP_PRCM_DROOP_CNT(n)           (0xA40u + 4u * (n))
#define SHP_PRCM_DROOP_CNT_MASK         0xFFFFu

/* POWER CAPPING (clusters 0 to 7, COMPUTE OPPs 0 to 7); a 0 in PERIOD,
 * RELEASE_COUNT, HYST or TIMEOUT is refused, and the lock covers EN too */
#define SHP_PRCM_PCAP_CLUSTER_COUNT     8u
#define SHP_PRCM_PCAP_CTRL              0xB00u
#define SHP_PRCM_PCAP_CTRL_EN(n)        (1u << (n))
#define SHP_PRCM_PCAP_CTRL_EN_MASK      0xFFu
#define SHP_PRCM_PCAP_CTRL_PERIOD_SHIFT 8u
#define SHP_PRCM_PCAP_CTRL_PERIOD_MASK  (0xFFu << 8)   /* microseconds */
#define SHP_PRCM_PCAP_CTRL_RELEASE_COUNT_SHIFT 16u
#define SHP_PRCM_PCAP_CTRL_RELEASE_COUNT_MASK (0xFu << 16)
#define SHP_PRCM_PCAP_CTRL_HYST_SHIFT   20u
#define SHP_PRCM_PCAP_CTRL_HYST_MASK    (0xFu << 20)
#define SHP_PRCM_PCAP_CTRL_TIMEOUT_SHIFT 24u
#define SHP_PRCM_PCAP_CTRL_TIMEOUT_MASK (0xFFu << 24)  /* microseconds */
#define SHP_PRCM_PCAP_CTRL_RESET        0x14440A00u
#define SHP_PRCM_PCAP_ERR               0xB04u
#define SHP_PRCM_PCAP_ERR_CEILING(n)    (1u << (n))
#define SHP_PRCM_PCAP_ERR_TIMEOUT(n)    (1u << (8u + (n)))
#define SHP_PRCM_PCAP_ERR_OVERRUN(n)    (1u << (16u + (n)))
#define SHP_PRCM_PCAP_ENERGY(e)         (0xB20u + 4u * (e))
#define SHP_PRCM_PCAP_ENERGY_MASK       0xFFu
#define SHP_PRCM_PCAP_BUDGET(n)         (0xB40u + 4u * (n))
#define SHP_PRCM_PCAP_STAT(n)           (0xB60u + 4u * (n))
#define SHP_PRCM_PCAP_STAT_LEVEL_SHIFT  0u
#define SHP_PRCM_PCAP_STAT_LEVEL_MASK   0x7u
#define SHP_PRCM_PCAP_STAT_RUN_SHIFT    4u
#define SHP_PRCM_PCAP_STAT_RUN_MASK     (0xFu << 4)
#define SHP_PRCM_PCAP_STAT_BUSY         (1u << 8)
#define SHP_PRCM_PCAP_EST(n)            (0xB80u + 4u * (n))

#endif /* SHP_PRCM_REGS_H */
