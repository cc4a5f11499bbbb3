/*
 * ard_regs.h - Arbor-DDRC register map: byte offsets of the 32-bit registers in the 4 KiB APB
 * window, and field masks and shifts, as listed in doc/registers.rst.
 *
 * Access rules: word-aligned accesses only; a write to a read-only register, a write with
 * PPROT[0] = 0 (unprivileged) and any access to an unmapped offset return PSLVERR and have no
 * effect. Registers owned by a unit are read from and written to that unit.
 */
#ifndef ARD_REGS_H
#define ARD_REGS_H

#include <stdint.h>

#define ARD_FIELD(reg_value, name) (((reg_value) & name##_MASK) >> name##_SHIFT)
#define ARD_FIELD_VAL(name, value) ((((uint32_t)(value)) << name##_SHIFT) & name##_MASK)

/* Identification */
#define ARD_REG_ID                 0x000u
#define ARD_ID_VALUE               0x41524443u /* "ARDC" */
#define ARD_REG_VERSION            0x004u
#define ARD_VERSION_MAJOR_MASK     0xFFFF0000u
#define ARD_VERSION_MAJOR_SHIFT    16u
#define ARD_VERSION_MINOR_MASK     0x0000FFFFu
#define ARD_VERSION_MINOR_SHIFT    0u
#define ARD_REG_HWCFG0             0x008u
#define ARD_HWCFG0_PORTS_MASK      0x0000000Fu
#define ARD_HWCFG0_PORTS_SHIFT     0u
#define ARD_HWCFG0_RANKS_MASK      0x000000F0u
#define ARD_HWCFG0_RANKS_SHIFT     4u
#define ARD_HWCFG0_DEV_W_MASK      0x00000F00u
#define ARD_HWCFG0_DEV_W_SHIFT     8u
#define ARD_HWCFG0_PROTO_MASK      0x00003000u /* 0 DDR4, 1 DDR5 */
#define ARD_HWCFG0_PROTO_SHIFT     12u
#define ARD_HWCFG_PROTO_DDR4       0u
#define ARD_HWCFG_PROTO_DDR5       1u
#define ARD_HWCFG0_CH_M1_MASK      0x0000C000u /* channels - 1 */
#define ARD_HWCFG0_CH_M1_SHIFT     14u
#define ARD_HWCFG0_NUM_DQ_MASK     0x00FF0000u
#define ARD_HWCFG0_NUM_DQ_SHIFT    16u
#define ARD_HWCFG0_AXI_BYTES_MASK  0xFF000000u
#define ARD_HWCFG0_AXI_BYTES_SHIFT 24u
#define ARD_REG_HWCFG1             0x00Cu
#define ARD_HWCFG1_RDQ_MASK        0x000000FFu
#define ARD_HWCFG1_RDQ_SHIFT       0u
#define ARD_HWCFG1_WRQ_MASK        0x0000FF00u
#define ARD_HWCFG1_WRQ_SHIFT       8u
#define ARD_HWCFG1_ROB_MASK        0x00FF0000u
#define ARD_HWCFG1_ROB_SHIFT       16u
#define ARD_HWCFG1_RD_TXN_MASK     0xFF000000u
#define ARD_HWCFG1_RD_TXN_SHIFT    24u

/* Control */
#define ARD_REG_CTRL               0x010u
#define ARD_CTRL_PERF_FREEZE       (1u << 0) /* RW */
#define ARD_CTRL_PERF_CLEAR        (1u << 1) /* WO */
#define ARD_CTRL_PERF_SNAP         (1u << 2) /* WO */
/* RW with two channels (reads 0 with one): channel of the unit registers of the command
 * monitor, refresh manager, scrub unit and of the device CE counters and marks */
#define ARD_CTRL_UNIT_CH_MASK      0x00000100u
#define ARD_CTRL_UNIT_CH_SHIFT     8u

/* Interrupts */
#define ARD_REG_IRQ_STATUS         0x020u /* W1C */
#define ARD_REG_IRQ_ENABLE         0x024u
#define ARD_REG_IRQ_TEST           0x028u /* WO: 1 sets the status bit */
#define ARD_IRQ_ECC_CE             (1u << 0)
#define ARD_IRQ_ECC_UE             (1u << 1)
#define ARD_IRQ_ECC_ADDR           (1u << 2)
#define ARD_IRQ_WBUF_CE            (1u << 3)
#define ARD_IRQ_WBUF_UE            (1u << 4)
#define ARD_IRQ_ENC_PAR            (1u << 5)
#define ARD_IRQ_PORT_PAR           (1u << 6)
#define ARD_IRQ_RD_VALID           (1u << 7)
#define ARD_IRQ_FAULT              (1u << 8)  /* an enabled fault status bit was set */
#define ARD_IRQ_ELOG               (1u << 9)
#define ARD_IRQ_DEV_MARK           (1u << 10)
#define ARD_IRQ_SCRUB_DONE         (1u << 11)
#define ARD_IRQ_ECC_INIT_DONE      (1u << 12)
#define ARD_IRQ_INIT_DONE          (1u << 13) /* DFI initialization list done */
#define ARD_IRQ_ALERT              (1u << 14) /* ALERT_n recovery done */
#define ARD_IRQ_CIM                (1u << 15) /* command-monitor violation */
#define ARD_IRQ_SEC_DENY           (1u << 16) /* secure region: access denied */
#define ARD_IRQ_MARK_REFUSED       (1u << 17) /* automatic no-margin mark refused */
#define ARD_IRQ_DEGRADED           (1u << 18) /* a no-margin mark came into force */
#define ARD_IRQ_FAILSAFE           (1u << 19) /* fail-safe state entered */
#define ARD_IRQ_ALL                0x000FFFFFu
#define ARD_NUM_IRQ                32u
/* Error events: bits 0..7, and the fault, error-log, device-mark, alert and monitor pulses */
#define ARD_IRQ_ERRORS             (0x000000FFu | ARD_IRQ_FAULT | ARD_IRQ_ELOG | \
                                    ARD_IRQ_DEV_MARK | ARD_IRQ_ALERT | ARD_IRQ_CIM)

/* Performance counters (snapshot, read only) */
#define ARD_REG_PERF_CYCLES        0x040u
#define ARD_REG_PERF_RD_BEATS      0x044u
#define ARD_REG_PERF_WR_BEATS      0x048u
#define ARD_REG_PERF_ACT           0x04Cu
#define ARD_REG_PERF_PRE           0x050u
#define ARD_REG_PERF_RD            0x054u
#define ARD_REG_PERF_WR            0x058u
#define ARD_REG_PERF_ROW_HIT       0x05Cu
#define ARD_REG_PERF_FWD           0x060u
#define ARD_NUM_PERF               9u

/* Address map */
#define ARD_REG_AMAP_SEL(k)        (0x100u + 4u * (uint32_t)(k)) /* k = 0..6 */
#define ARD_AMAP_SEL_PER_REG       5u
#define ARD_AMAP_SEL_W             6u
#define ARD_AMAP_SEL_MASK          0x3Fu
#define ARD_AMAP_SEL_ZERO          63u /* selector of a constant 0 */
#define ARD_REG_AMAP_BG_XOR(b)     (0x120u + 4u * (uint32_t)(b)) /* b = 0..1 */
#define ARD_REG_AMAP_RANK_XOR(b)   (0x128u + 4u * (uint32_t)(b)) /* b = 0..1 */
#define ARD_AMAP_XOR_MASK          0x0003FFFFu
#define ARD_REG_AMAP_WIN_BASE      0x130u
#define ARD_REG_AMAP_WIN_LIMIT     0x134u
#define ARD_REG_AMAP_BA_XOR(b)     (0x138u + 4u * (uint32_t)(b)) /* b = 0..1 */
#define ARD_AMAP_WIN_MASK          0x000FFFFFu
/* Line-address bits */
#define ARD_LINE_COL_LSB           0u  /* 7 bits */
#define ARD_LINE_ROW_LSB           7u  /* 18 bits */
#define ARD_LINE_BA_LSB            25u /* 2 bits */
#define ARD_LINE_BG_LSB            27u /* 2 bits */
#define ARD_LINE_RANK_LSB          29u /* 2 bits */

/* DRAM timing, one value in nCK per register, field [15:0]. A value above the register's
 * legal maximum is stored (and read back) as the maximum: 63, TIM_FAW 127, TIM_RAS, TIM_RC,
 * TIM_MOD and TIM_ZQCS 255, TIM_RFC, TIM_XS and TIM_ZQCL 2047; TIM_PL and TIM_REFI take any
 * 16-bit value. */
#define ARD_TIM_MASK               0x0000FFFFu
#define ARD_TIM_MAX_SHORT          63u
#define ARD_TIM_MAX_FAW            127u
#define ARD_TIM_MAX_MID            255u
#define ARD_TIM_MAX_LONG           2047u
#define ARD_REG_TIM_CL             0x200u
#define ARD_REG_TIM_CWL            0x204u
#define ARD_REG_TIM_AL             0x208u
#define ARD_REG_TIM_PL             0x20Cu
#define ARD_REG_TIM_RCD            0x210u
#define ARD_REG_TIM_RP             0x214u
#define ARD_REG_TIM_RAS            0x218u
#define ARD_REG_TIM_RC             0x21Cu
#define ARD_REG_TIM_RTP            0x220u
#define ARD_REG_TIM_WR             0x224u
#define ARD_REG_TIM_CCD_S          0x228u
#define ARD_REG_TIM_CCD_L          0x22Cu
#define ARD_REG_TIM_RRD_S          0x230u
#define ARD_REG_TIM_RRD_L          0x234u
#define ARD_REG_TIM_WTR_S          0x238u
#define ARD_REG_TIM_WTR_L          0x23Cu
#define ARD_REG_TIM_FAW            0x240u
#define ARD_REG_TIM_RFC            0x244u
#define ARD_REG_TIM_REFI           0x248u
#define ARD_REG_TIM_XP             0x24Cu
#define ARD_REG_TIM_XS             0x250u
#define ARD_REG_TIM_MRD            0x254u
#define ARD_REG_TIM_MOD            0x258u
#define ARD_REG_TIM_ZQCS           0x25Cu
#define ARD_REG_TIM_ZQCL           0x260u
#define ARD_REG_TIM_CKE            0x264u
#define ARD_REG_TIM_CKSRE          0x268u
#define ARD_REG_TIM_CKSRX          0x26Cu
#define ARD_REG_TIM_RTR_RD         0x270u
#define ARD_REG_TIM_RTR_WR         0x274u
#define ARD_REG_TIM_RTW_EXTRA      0x278u
#define ARD_REG_TIM_WR_CRC_DM      0x27Cu
#define ARD_REG_TIM_PREAMBLE       0x280u
#define ARD_TIM_PREAMBLE_RD2       (1u << 0)
#define ARD_TIM_PREAMBLE_WR2       (1u << 1)

/* server-ddr5 only (unmapped in the DDR4 configurations): DDR5 timing of both subchannels,
 * one value in nCK per register, field [15:0], then the preamble register. A value above the
 * register's legal maximum is stored (and read back) as the maximum: 127, D5_TIM_RAS, D5_TIM_RC
 * and D5_TIM_FAW 255, D5_TIM_RFC 2047; D5_TIM_RFCSB, D5_TIM_REFSBRD and D5_TIM_REFI take any
 * 16-bit value. */
#define ARD_D5_TIM_MAX_SHORT       127u
#define ARD_D5_TIM_MAX_MID         255u
#define ARD_D5_TIM_MAX_LONG        2047u
#define ARD_REG_D5_TIM_BASE        0xE00u
#define ARD_REG_D5_TIM_CL          0xE00u
#define ARD_REG_D5_TIM_CWL         0xE04u
#define ARD_REG_D5_TIM_RCD         0xE08u
#define ARD_REG_D5_TIM_RP          0xE0Cu
#define ARD_REG_D5_TIM_RAS         0xE10u
#define ARD_REG_D5_TIM_RC          0xE14u
#define ARD_REG_D5_TIM_RTP         0xE18u
#define ARD_REG_D5_TIM_WR          0xE1Cu
#define ARD_REG_D5_TIM_CCD_S       0xE20u
#define ARD_REG_D5_TIM_CCD_L       0xE24u
#define ARD_REG_D5_TIM_CCD_L_WR    0xE28u
#define ARD_REG_D5_TIM_CCD_S_WR    0xE2Cu
#define ARD_REG_D5_TIM_WTR_S       0xE30u
#define ARD_REG_D5_TIM_WTR_L       0xE34u
#define ARD_REG_D5_TIM_RTW_EXTRA   0xE38u
#define ARD_REG_D5_TIM_RRD_S       0xE3Cu
#define ARD_REG_D5_TIM_RRD_L       0xE40u
#define ARD_REG_D5_TIM_FAW         0xE44u
#define ARD_REG_D5_TIM_PPD         0xE48u
#define ARD_REG_D5_TIM_RTR_RD      0xE4Cu
#define ARD_REG_D5_TIM_RTR_WR      0xE50u
#define ARD_REG_D5_TIM_RFC         0xE54u
#define ARD_REG_D5_TIM_RFCSB       0xE58u
#define ARD_REG_D5_TIM_REFSBRD     0xE5Cu
#define ARD_REG_D5_TIM_REFI        0xE60u
#define ARD_REG_D5_TIM_MRD         0xE64u
#define ARD_REG_D5_TIM_MRW         0xE68u
#define ARD_REG_D5_TIM_PREAMBLE    0xE6Cu /* [0] rd_pre2, [1] wr_pre2 */
#define ARD_NUM_D5_TIM             27u

/* server-ddr5 only: DDR5 address map */
#define ARD_REG_D5_AMAP_SEL(k)     (0xD00u + 4u * (uint32_t)(k)) /* k = 0..5, bits 5k..5k+4 */
#define ARD_D5_AMAP_SEL_REGS       6u
#define ARD_REG_D5_AMAP_SUBCH_SEL  0xD18u /* [5:0] AXI bit of the subchannel */
#define ARD_REG_D5_AMAP_SUBCH_XOR  0xD1Cu /* [31:0] line-index hash mask */
#define ARD_REG_D5_AMAP_BG_XOR(b)  (0xD20u + 4u * (uint32_t)(b)) /* b = 0..2 */
#define ARD_REG_D5_AMAP_BA_XOR(b)  (0xD2Cu + 4u * (uint32_t)(b)) /* b = 0..1 */
#define ARD_REG_D5_AMAP_RANK_XOR   0xD34u
#define ARD_D5_AMAP_XOR_MASK       0x0001FFFFu /* row R16..R0 */
#define ARD_REG_D5_AMAP_WIN_BASE   0xD38u
#define ARD_REG_D5_AMAP_WIN_LIMIT  0xD3Cu
#define ARD_D5_AMAP_WIN_MASK       0x000FFFFFu

/* DFI */
#define ARD_REG_DFI_TPHY_WRLAT     0x300u
#define ARD_REG_DFI_TRDDATA_EN     0x304u
#define ARD_REG_DFI_TPHY_RDLAT     0x308u
#define ARD_REG_DFI_ODT            0x30Cu
#define ARD_DFI_ODT_WR_SHIFT(r)    (4u * (uint32_t)(r))
#define ARD_DFI_ODT_RD_SHIFT(r)    (16u + 4u * (uint32_t)(r))
#define ARD_REG_DFI_CTRL           0x310u
#define ARD_DFI_CTRL_CA_PARITY     (1u << 0)
#define ARD_DFI_CTRL_WR_CRC        (1u << 1)
#define ARD_DFI_CTRL_GEAR_DOWN     (1u << 2)
#define ARD_DFI_CTRL_INIT_SKIP     (1u << 3)
#define ARD_DFI_CTRL_RANK_EN_MASK  0x00000F00u
#define ARD_DFI_CTRL_RANK_EN_SHIFT 8u

/* Scheduler */
#define ARD_REG_SCHED_WM                0x340u
#define ARD_SCHED_WM_HI_MASK            0x0000007Fu
#define ARD_SCHED_WM_HI_SHIFT           0u
#define ARD_SCHED_WM_LO_MASK            0x00007F00u
#define ARD_SCHED_WM_LO_SHIFT           8u
#define ARD_SCHED_WM_RD_BATCH_MASK      0x007F0000u
#define ARD_SCHED_WM_RD_BATCH_SHIFT     16u
#define ARD_SCHED_WM_WR_BATCH_MASK      0x7F000000u
#define ARD_SCHED_WM_WR_BATCH_SHIFT     24u
#define ARD_REG_SCHED_CTRL              0x344u
#define ARD_SCHED_CTRL_STARVE_MASK      0x00000FFFu
#define ARD_SCHED_CTRL_STARVE_SHIFT     0u
#define ARD_SCHED_CTRL_PAGE_MASK        0x00003000u
#define ARD_SCHED_CTRL_PAGE_SHIFT       12u
#define ARD_SCHED_PAGE_OPEN             0u
#define ARD_SCHED_PAGE_CLOSED           1u
#define ARD_SCHED_PAGE_ADAPTIVE         2u
#define ARD_SCHED_CTRL_HIST_THR_MASK    0x000F0000u
#define ARD_SCHED_CTRL_HIST_THR_SHIFT   16u
#define ARD_SCHED_CTRL_RSV_RMW_MASK     0x00F00000u
#define ARD_SCHED_CTRL_RSV_RMW_SHIFT    20u
#define ARD_SCHED_CTRL_RSV_SCRUB_MASK   0x0F000000u
#define ARD_SCHED_CTRL_RSV_SCRUB_SHIFT  24u
/* The two reservations are stored as at least 1 each and together at most the read-queue
 * entries (HWCFG1[7:0]) less one; beyond that the RMW field keeps up to the limit less one and
 * the scrub field what is left. */
#define ARD_REG_SCHED_RETIRE            0x348u
#define ARD_SCHED_RETIRE_DLY_MASK       0x00000FFFu
#define ARD_SCHED_RETIRE_DLY_SHIFT      0u
#define ARD_SCHED_RETIRE_PREP_MASK      0x0FFF0000u
#define ARD_SCHED_RETIRE_PREP_SHIFT     16u

/* QoS */
#define ARD_REG_QOS_CTRL                0x380u
#define ARD_QOS_CTRL_PRIO_SHIFT(p)      (4u * (uint32_t)(p))
#define ARD_QOS_CTRL_PRIO_W_MASK        0xFu
#define ARD_QOS_CTRL_AGING_MASK         0x00FF0000u
#define ARD_QOS_CTRL_AGING_SHIFT        16u
#define ARD_QOS_CTRL_CREDIT_EN          (1u << 24)
#define ARD_REG_QOS_CREDIT(p)           (0x390u + 4u * (uint32_t)(p)) /* p = 0..3 */
#define ARD_QOS_CREDIT_RATE_MASK        0x000000FFu
#define ARD_QOS_CREDIT_RATE_SHIFT       0u
#define ARD_QOS_CREDIT_MAX_MASK         0x0FFF0000u
#define ARD_QOS_CREDIT_MAX_SHIFT        16u

/* ECC */
#define ARD_REG_ECC_CTRL                0x3C0u
#define ARD_ECC_CTRL_EN                 (1u << 0)
#define ARD_ECC_CTRL_ADDR_FOLD          (1u << 1)
#define ARD_ECC_CTRL_DEMAND_SCRUB       (1u << 2)
#define ARD_ECC_CTRL_RETRY_MAX_MASK     0x000000F0u
#define ARD_ECC_CTRL_RETRY_MAX_SHIFT    4u
#define ARD_ECC_CTRL_CE_THR_MASK        0x0000FF00u
#define ARD_ECC_CTRL_CE_THR_SHIFT       8u

/* Refresh and power */
#define ARD_REG_REF_CTRL                0x400u
#define ARD_REF_CTRL_EN                 (1u << 0)
#define ARD_REF_CTRL_POSTPONE_MASK      0x000000F0u
#define ARD_REF_CTRL_POSTPONE_SHIFT     4u
#define ARD_REF_CTRL_PULLIN_MASK        0x00000F00u
#define ARD_REF_CTRL_PULLIN_SHIFT       8u
#define ARD_REG_REF_ZQ_INTERVAL         0x404u
#define ARD_REG_REF_PD_IDLE             0x408u
#define ARD_REG_REF_SR_IDLE             0x40Cu
#define ARD_REF_CTRL_FGR_MASK           0x00003000u
#define ARD_REF_CTRL_FGR_SHIFT          12u
#define ARD_REF_CTRL_FGR_1X             0u
#define ARD_REF_CTRL_FGR_2X             1u
#define ARD_REF_CTRL_FGR_4X             2u
#define ARD_REF_CTRL_TEMP_2X            (1u << 14)
#define ARD_REF_CTRL_ZQ_EN              (1u << 16)
#define ARD_REF_CTRL_ZQ_SRX_LONG        (1u << 17)
#define ARD_REF_CTRL_SR_CLK_DIS         (1u << 18)
#define ARD_REF_CTRL_LP_PD_EN           (1u << 20)
#define ARD_REF_CTRL_LP_SR_EN           (1u << 21)
#define ARD_REF_CTRL_QUIESCE_SR         (1u << 24)
#define ARD_REG_REF_RFC                 0x410u  /* [15:0] tRFC2, [31:16] tRFC4 (nCK), each at
                                                  * most ARD_TIM_MAX_LONG */
#define ARD_REG_REF_LP                  0x414u
#define ARD_REF_LP_WAKEUP_PD_MASK       0x0000000Fu
#define ARD_REF_LP_WAKEUP_SR_MASK       0x000000F0u
#define ARD_REF_LP_WAKEUP_SR_SHIFT      4u
#define ARD_REF_LP_TMO_MASK             0xFFFF0000u
#define ARD_REF_LP_TMO_SHIFT            16u
#define ARD_REG_REF_QUIESCE_TMO         0x418u
#define ARD_REG_REF_IDLE                0x41Cu  /* [15:0] idle cycles before a non-urgent REF */
#define ARD_REG_REF_XSDLL               0x420u  /* [15:0] tXSDLL (nCK): SRX to the first RD/WR */
#define ARD_REF_XSDLL_DDR4_3200         1024u   /* tDLLK of DDR4-3200 (reset value) */
#define ARD_REG_REF_LIMIT               0x424u  /* 2x / 4x postponement and pull-in limits */
#define ARD_REF_LIMIT_POST_2X_SHIFT     0u      /* [4:0] postponed REF2s, at most 16 */
#define ARD_REF_LIMIT_PULL_2X_SHIFT     8u      /* [12:8] pulled-in REF2s, at most 16 */
#define ARD_REF_LIMIT_POST_4X_SHIFT     16u     /* [21:16] postponed REF4s, at most 32 */
#define ARD_REF_LIMIT_PULL_4X_SHIFT     24u     /* [29:24] pulled-in REF4s, at most 32 */

/* Refresh and power manager: status, commands and counters */
#define ARD_REG_REF_STATUS              0x600u
#define ARD_REF_STATUS_Q_STATE_MASK     0x00000007u
#define ARD_REF_STATUS_Q_ACK            (1u << 3)
#define ARD_REF_STATUS_LP_STATE_MASK    0x00000070u
#define ARD_REF_STATUS_LP_STATE_SHIFT   4u
#define ARD_REF_STATUS_LP_REQ           (1u << 8)
#define ARD_REF_STATUS_LP_ACK           (1u << 9)
#define ARD_REF_STATUS_CLK_DIS          (1u << 10)
#define ARD_REF_STATUS_PORT_GATE        (1u << 11)
#define ARD_REF_STATUS_PORTS_QUIET      (1u << 12)
#define ARD_REF_STATUS_MODE_PEND        (1u << 13)  /* REF_CTRL mode not yet applied */
#define ARD_REF_STATUS_MODE_HOLD        (1u << 14)  /* ranks hold their REFs: write MR3 now */
#define ARD_REF_STATUS_PD_SHIFT         16u
#define ARD_REF_STATUS_SR_SHIFT         20u
#define ARD_REF_STATUS_CKE_LOW_SHIFT    24u
#define ARD_REF_STATUS_OCC_SHIFT        28u
#define ARD_REG_REF_CMD                 0x604u
#define ARD_REF_CMD_REF(r)              (1u << (r))
#define ARD_REF_CMD_ZQCS(r)             (1u << (8u + (r)))
#define ARD_REF_CMD_MODE_DONE           (1u << 16)  /* MR3 written: apply the REF_CTRL mode */
#define ARD_REG_REF_PWR_CTRL            0x608u
#define ARD_REF_PWR_CTRL_SR_REQ         (1u << 0)
#define ARD_REG_REF_FAULT               0x60Cu
#define ARD_REF_FAULT_LP_TMO            (1u << 0)
#define ARD_REF_FAULT_Q_TMO             (1u << 1)
#define ARD_REF_FAULT_LP_DROP           (1u << 2)  /* dfi_lp_ack not dropped in time */
#define ARD_REG_REF_TICK                0x610u
#define ARD_REG_REF_ZQ_TIMER            0x614u
#define ARD_REG_REF_LP_TIMER            0x618u
#define ARD_REG_REF_Q_TIMER             0x61Cu
#define ARD_REG_REF_RANK_STATE(r)       (0x620u + 16u * (r))
#define ARD_REG_REF_RANK_IDLE(r)        (0x624u + 16u * (r))
#define ARD_REG_REF_RANK_REF_CNT(r)     (0x628u + 16u * (r))
#define ARD_REG_REF_RANK_BUSY(r)        (0x62Cu + 16u * (r))
#define ARD_REF_RANK_PWR_MASK           0x00000003u
#define ARD_REF_RANK_REQ                (1u << 3)
#define ARD_REF_RANK_CMD_MASK           0x000000F0u
#define ARD_REF_RANK_CMD_SHIFT          4u
#define ARD_REF_RANK_DEBT_MASK          0x00007F00u  /* two's complement, 7 bits */
#define ARD_REF_RANK_DEBT_SHIFT         8u
#define ARD_REF_RANK_GAP_MASK           0x000F0000u
#define ARD_REF_RANK_GAP_SHIFT          16u
#define ARD_REF_RANK_URGENT             (1u << 20)
#define ARD_REF_RANK_GRP_MASK           0x06000000u  /* REFs since SRX or mode change, mod 4 */
#define ARD_REF_RANK_GRP_SHIFT          25u
#define ARD_REF_RANK_EXTRA_MASK         0x38000000u  /* extra REFs of 2x / 4x owed after SRX */
#define ARD_REF_RANK_EXTRA_SHIFT        27u
#define ARD_REF_RANK_SRX_REF            (1u << 30)   /* no REF since SRX yet */
#define ARD_REF_RANK_DLL                (1u << 31)   /* tXSDLL after SRX running */

/* Diagnostic error injection */
#define ARD_REG_INJ_CTRL                0x440u
#define ARD_INJ_CTRL_EN                 (1u << 0)
#define ARD_INJ_CTRL_ONCE               (1u << 1)
#define ARD_INJ_CTRL_ADDR_MATCH         (1u << 2)
#define ARD_INJ_CTRL_KIND_MASK          0x000000F0u
#define ARD_INJ_CTRL_KIND_SHIFT         4u
#define ARD_INJ_CTRL_PIN_MASK           0x00007F00u
#define ARD_INJ_CTRL_PIN_SHIFT          8u
#define ARD_INJ_CTRL_DEVICE_MASK        0x001F0000u
#define ARD_INJ_CTRL_DEVICE_SHIFT       16u
#define ARD_INJ_CTRL_PATTERN_MASK       0xFF000000u
#define ARD_INJ_CTRL_PATTERN_SHIFT      24u
#define ARD_REG_INJ_ADDR                0x444u /* line address of the address match */
#define ARD_REG_INJ_SKIP                0x448u /* [15:0] eligible writes passed over */
#define ARD_INJ_KIND_DATA_PIN           0u
#define ARD_INJ_KIND_DATA_DEVICE        1u
#define ARD_INJ_KIND_ADDR_FOLD          2u
#define ARD_INJ_KIND_CA_PARITY          3u
#define ARD_INJ_KIND_WR_CRC             4u
#define ARD_INJ_KIND_WBUF_BIT           5u
#define ARD_INJ_KIND_PORT_PARITY        6u
#define ARD_INJ_KIND_MONITOR_RULE       7u
#define ARD_INJ_KIND_TIMING_COPY_PAR    8u

/* ---- Unit-owned registers (fault collector, error log, monitor, scrub, sequencer) ---- */

/* Fault collector */
#define ARD_REG_FAULT_STATUS            0x800u /* W1C */
#define ARD_REG_FAULT_ENABLE            0x804u
#define ARD_FAULT_CE                    (1u << 0)
#define ARD_FAULT_UE                    (1u << 1)
#define ARD_FAULT_FATAL                 (1u << 2)
#define ARD_REG_FAULT_SRC_STATUS        0x808u /* W1C, bit n = fault source n */
#define ARD_REG_FAULT_SRC_ENABLE        0x80Cu
#define ARD_REG_FAULT_SEV(k)            (0x810u + 4u * (uint32_t)(k)) /* k = 0..1 */
#define ARD_FAULT_SEV_SHIFT(n)          (2u * ((uint32_t)(n) & 15u))
#define ARD_FAULT_SEV_CE                0u
#define ARD_FAULT_SEV_UE                1u
#define ARD_FAULT_SEV_FATAL             2u
#define ARD_REG_FAULT_TEST              0x818u /* WO: 1 sets the FAULT_STATUS bit */
#define ARD_REG_FAULT_CTRL              0x81Cu
#define ARD_FAULT_CTRL_HALT             (1u << 0)
#define ARD_NUM_FAULT_SRC               29u
/* Fault sources (bit numbers of FAULT_SRC_*) */
#define ARD_FSRC_ECC_CE                 0u
#define ARD_FSRC_ECC_UE                 1u
#define ARD_FSRC_ECC_ADDR               2u
#define ARD_FSRC_ECC_POISON             3u
#define ARD_FSRC_WBUF_CE                4u
#define ARD_FSRC_WBUF_UE                5u
#define ARD_FSRC_ENC_PAR                6u
#define ARD_FSRC_PORT_PAR               7u
#define ARD_FSRC_RD_VALID               8u
#define ARD_FSRC_DEV_MARK               9u
#define ARD_FSRC_SCRUB_UE               10u
#define ARD_FSRC_CA_ALERT               11u
#define ARD_FSRC_CRC_ALERT              12u
#define ARD_FSRC_CIM_VIOL               13u
#define ARD_FSRC_REPLAY_GAP             14u
#define ARD_FSRC_ALERT_LIMIT            15u
#define ARD_FSRC_ALERT_TMO              16u
#define ARD_FSRC_TIM_COPY_PAR           17u
#define ARD_FSRC_TMO_INIT               18u
#define ARD_FSRC_TMO_CTRLUPD            19u
#define ARD_FSRC_TMO_PHYUPD             20u
#define ARD_FSRC_TMO_LP                 21u
#define ARD_FSRC_TMO_QUIESCE            22u
#define ARD_FSRC_WDOG_PORT              23u
#define ARD_FSRC_WDOG_REFRESH           24u
#define ARD_FSRC_WDOG_PROGRESS          25u
#define ARD_FSRC_DEV_DEGRADED           26u /* a no-margin mark came into force (pulse) */
#define ARD_FSRC_SEC_DENY               27u /* access denied by a secure region */
#define ARD_FSRC_WR_SUBCH               28u /* DDR5: write of the other subchannel, not written */

/* Error log: first record since the clear and latest record */
#define ARD_REG_ELOG_FIRST_ADDR         0x820u /* expected line address */
#define ARD_REG_ELOG_FIRST_SYN0         0x824u /* S1..S4, [7:0] S1 */
#define ARD_REG_ELOG_FIRST_SYN1         0x828u /* S5..S8 */
#define ARD_REG_ELOG_FIRST_INFO         0x82Cu
#define ARD_REG_ELOG_LAST_ADDR          0x830u
#define ARD_REG_ELOG_LAST_SYN0          0x834u
#define ARD_REG_ELOG_LAST_SYN1          0x838u
#define ARD_REG_ELOG_LAST_INFO          0x83Cu
#define ARD_ELOG_INFO_CLASS_MASK        0x0000000Fu
#define ARD_ELOG_INFO_CLASS_SHIFT       0u
#define ARD_ELOG_INFO_SRC_MASK          0x00000030u
#define ARD_ELOG_INFO_SRC_SHIFT         4u
#define ARD_ELOG_INFO_PORT_MASK         0x000000C0u
#define ARD_ELOG_INFO_PORT_SHIFT        6u
#define ARD_ELOG_INFO_DEVICE_MASK       0x00001F00u
#define ARD_ELOG_INFO_DEVICE_SHIFT      8u
#define ARD_ELOG_INFO_DEVICE_VALID      (1u << 13)
#define ARD_ELOG_INFO_LAST              (1u << 14) /* the read retired with this decode */
#define ARD_ELOG_INFO_MARK_USED         (1u << 15)
#define ARD_ELOG_INFO_PIN_MASK          0x007F0000u /* lowest error code position */
#define ARD_ELOG_INFO_PIN_SHIFT         16u
#define ARD_ELOG_INFO_RETRY_MASK        0x0F000000u
#define ARD_ELOG_INFO_RETRY_SHIFT       24u
#define ARD_ELOG_INFO_CH_SHIFT          28u /* channel (subchannel at server-ddr5) */
#define ARD_ELOG_INFO_CH_MASK           0x10000000u
#define ARD_ELOG_INFO_VALID             (1u << 31)
#define ARD_REG_ELOG_OVERFLOW           0x840u
#define ARD_REG_ELOG_CTRL               0x844u /* WO */
#define ARD_ELOG_CTRL_CLEAR             (1u << 0)
#define ARD_REG_ELOG_FIRST_ADDR_RX      0x848u /* reconstructed received address */
#define ARD_REG_ELOG_FIRST_POS(k)       (0x84Cu + 4u * (uint32_t)(k)) /* positions 32k.. */
#define ARD_REG_ELOG_FIRST_TIME         0x858u /* controller cycles */
#define ARD_REG_ELOG_FIRST_SRC          0x85Cu
#define ARD_REG_ELOG_LAST_ADDR_RX       0x860u
#define ARD_REG_ELOG_LAST_POS(k)        (0x864u + 4u * (uint32_t)(k))
#define ARD_REG_ELOG_LAST_TIME          0x870u
#define ARD_REG_ELOG_LAST_SRC           0x874u
#define ARD_ELOG_SRC_SLOT_MASK          0x0000003Fu /* reorder slot of a port read */
#define ARD_ELOG_SRC_QIDX_MASK          0x00003F00u /* read-queue entry */
#define ARD_ELOG_SRC_QIDX_SHIFT         8u
#define ARD_REG_ELOG_IRQ_STATUS         0x878u /* W1C, one bit per class */
#define ARD_REG_ELOG_IRQ_ENABLE         0x87Cu
/* Record classes (ELOG_*_INFO[3:0], bit of ELOG_IRQ_STATUS/ENABLE) */
#define ARD_ERR_NONE                    0u
#define ARD_ERR_CE                      1u
#define ARD_ERR_ADDR                    2u
#define ARD_ERR_POISON                  3u
#define ARD_ERR_UE                      4u
#define ARD_ERR_WBUF_CE                 5u
#define ARD_ERR_WBUF_UE                 6u
#define ARD_ERR_ENC_PAR                 7u
#define ARD_ERR_PORT_PAR                8u
#define ARD_ERR_CA_ALERT                9u
#define ARD_ERR_CRC_ALERT               10u
#define ARD_ERR_CIM_VIOL                11u
#define ARD_ERR_DEV_MARK                12u
#define ARD_ERR_RD_VALID                13u
#define ARD_ERR_MARK_REFUSED            14u /* a threshold mark refused (no margin) */
/* Record sources (ELOG_*_INFO[5:4]) */
#define ARD_ELOG_SRC_PORT               0u
#define ARD_ELOG_SRC_RMW                1u
#define ARD_ELOG_SRC_SCRUB              2u
#define ARD_ELOG_SRC_OTHER              3u

/* Device CE counters (4 devices of 8 bits per register, rank DEV_CE_SEL) and marks */
#define ARD_REG_DEV_CE_CNT(k)           (0x880u + 4u * (uint32_t)(k)) /* k = 0..4 */
#define ARD_DEV_CE_SHIFT(d)             (8u * ((uint32_t)(d) & 3u))
#define ARD_REG_DEV_CE_SEL              0x894u /* [1:0] rank shown */
#define ARD_REG_DEV_CE_LEAK             0x898u /* decrement every N x 1024 cycles, 0: off */
#define ARD_REG_DEV_CE_CTRL             0x89Cu /* WO */
#define ARD_DEV_CE_CTRL_CLEAR           (1u << 0)
#define ARD_REG_DEV_MARK                0x8A0u /* bitmap of marked devices */
#define ARD_REG_DEV_MARK_STATUS         0x8A4u
#define ARD_DEV_MARK_STATUS_DEV0_MASK   0x0000001Fu
#define ARD_DEV_MARK_STATUS_VALID0      (1u << 7)
#define ARD_DEV_MARK_STATUS_DEV1_MASK   0x00001F00u
#define ARD_DEV_MARK_STATUS_DEV1_SHIFT  8u
#define ARD_DEV_MARK_STATUS_VALID1      (1u << 15)
#define ARD_DEV_MARK_STATUS_REFUSED     (1u << 16)
#define ARD_DEV_MARK_STATUS_NO_FREE     (1u << 17)
#define ARD_DEV_MARK_STATUS_MAX_MASK    0x0F000000u
#define ARD_DEV_MARK_STATUS_MAX_SHIFT   24u
/* Margin policy: a mark set that erases all 8 check symbols (two x4 marks, the x8 mark) leaves
 * no margin for detection and is taken only with DEV_MARK_CTRL.nomargin_en */
#define ARD_REG_DEV_MARK_CTRL           0x8A8u
#define ARD_DEV_MARK_CTRL_NOMARGIN_EN   (1u << 0)
#define ARD_REG_DEV_MARK_MARGIN         0x8ACu /* W1C bit 1, the other fields read-only */
#define ARD_DEV_MARK_MARGIN_DEGRADED    (1u << 0)  /* a no-margin mark set is in force */
#define ARD_DEV_MARK_MARGIN_REFUSED     (1u << 1)  /* threshold marking refused a mark (W1C) */
#define ARD_DEV_MARK_MARGIN_SW_REFUSED  (1u << 2)  /* last DEV_MARK write refused: no margin */
#define ARD_DEV_MARK_MARGIN_LEFT_MASK   0x000000F0u /* check symbols left for detection */
#define ARD_DEV_MARK_MARGIN_LEFT_SHIFT  4u
#define ARD_DEV_MARK_MARGIN_DEV_MASK    0x00001F00u /* device of the latest refusal */
#define ARD_DEV_MARK_MARGIN_DEV_SHIFT   8u
#define ARD_DEV_MARK_MARGIN_RANK_MASK   0x00030000u /* rank of its counter */
#define ARD_DEV_MARK_MARGIN_RANK_SHIFT  16u
#define ARD_DEV_MARK_MARGIN_CNT_MASK    0xFF000000u /* refusals since the clear, saturating */
#define ARD_DEV_MARK_MARGIN_CNT_SHIFT   24u

/* Command integrity monitor, ALERT_n and replay */
#define ARD_REG_CIM_CTRL                0x8C0u
#define ARD_CIM_CTRL_CHECK              (1u << 0)
#define ARD_CIM_CTRL_BLOCK              (1u << 1)
#define ARD_CIM_CTRL_REC_OFF            (1u << 2)
#define ARD_CIM_CTRL_PRE_IDLE           (1u << 3)
#define ARD_REG_CIM_STATUS              0x8C4u /* W1C */
#define ARD_CIM_STATUS_VIOLATION        (1u << 0)
#define ARD_CIM_STATUS_BLOCKED          (1u << 1)
#define ARD_CIM_STATUS_COPY_PARITY      (1u << 2)
#define ARD_CIM_STATUS_CA_ALERT         (1u << 3)
#define ARD_CIM_STATUS_CRC_ALERT        (1u << 4)
#define ARD_CIM_STATUS_REPLAY_GAP       (1u << 5)
#define ARD_CIM_STATUS_ALERT_LIMIT      (1u << 6)
#define ARD_CIM_STATUS_ALERT_TIMEOUT    (1u << 7)
#define ARD_CIM_STATUS_VIOL_OVERFLOW    (1u << 8)
#define ARD_CIM_STATUS_INJ_DONE         (1u << 9)
#define ARD_REG_CIM_VIOL_INFO           0x8C8u
#define ARD_CIM_VIOL_CMD(v)             ((v) & 0xFu)
#define ARD_CIM_VIOL_RULE(v)            (((v) >> 4) & 0xFFu)
#define ARD_CIM_VIOL_RANK(v)            (((v) >> 12) & 0x3u)
#define ARD_CIM_VIOL_BANK(v)            (((v) >> 16) & 0xFu)
#define ARD_CIM_VIOL_PHASE(v)           (((v) >> 20) & 0x3u)
#define ARD_CIM_VIOL_COLUMN             (1u << 22)
#define ARD_CIM_VIOL_BLOCKED            (1u << 23)
#define ARD_CIM_VIOL_VALID              (1u << 31)
#define ARD_REG_CIM_VIOL_ADDR           0x8CCu
#define ARD_REG_CIM_VIOL_COUNT          0x8D0u
#define ARD_REG_CIM_BLOCK_COUNT         0x8D4u
#define ARD_REG_CIM_STATE               0x8D8u
#define ARD_REG_CIM_ALERT_WIN           0x8DCu
#define ARD_CIM_ALERT_WIN(par, crc, pw) (((uint32_t)(par) & 0xFFu) | \
                                         (((uint32_t)(crc) & 0xFFu) << 8) | \
                                         (((uint32_t)(pw) & 0xFFu) << 16))
#define ARD_REG_CIM_INJ_SEL             0x8E0u
#define ARD_CIM_INJ_SEL(cmd, n, field)  (((uint32_t)(cmd) & 0xFu) | \
                                         ((((uint32_t)(n) - 1u) & 0xFFu) << 4) | \
                                         (((uint32_t)(field) & 0x7u) << 12))
#define ARD_CIM_INJ_SEL_EARLY           (1u << 15)
#define ARD_REG_CIM_INJ_XOR             0x8E4u
#define ARD_REG_ALERT_COUNT             0x900u
#define ARD_REG_REPLAY_COUNT            0x904u
#define ARD_REG_ALERT_LIMIT             0x908u
#define ARD_REG_ALERT_TIMEOUT           0x90Cu
#define ARD_REG_ALERT_CRC_COUNT         0x910u
#define ARD_REG_REPLAY_WR_COUNT         0x914u
#define ARD_REG_REPLAY_MNT_COUNT        0x918u
#define ARD_REG_REPLAY_GAP_COUNT        0x91Cu
#define ARD_REG_ALERT_QUIET             0x920u

/* Patrol scrub and ECC initialization */
#define ARD_REG_SCRUB_CTRL              0x940u
#define ARD_SCRUB_CTRL_PATROL           (1u << 0)
#define ARD_SCRUB_CTRL_ONCE             (1u << 1)
#define ARD_SCRUB_CTRL_POISON_UE        (1u << 2)
#define ARD_SCRUB_CTRL_PASS_TIME        (1u << 3)
#define ARD_REG_SCRUB_INTERVAL          0x944u /* cycles between patrol reads */
#define ARD_REG_SCRUB_STATUS            0x948u /* completed passes */
#define ARD_REG_SCRUB_START             0x94Cu /* line address of the first corner */
#define ARD_REG_SCRUB_END               0x950u /* line address of the last corner */
#define ARD_REG_SCRUB_RANKS             0x954u /* [3:0] ranks walked */
#define ARD_REG_SCRUB_INFO              0x958u
#define ARD_SCRUB_INFO_PATROL_RUN       (1u << 0)
#define ARD_SCRUB_INFO_PASS_END         (1u << 1)
#define ARD_SCRUB_INFO_INIT_BUSY        (1u << 2)
#define ARD_SCRUB_INFO_INIT_DONE        (1u << 3)
#define ARD_SCRUB_INFO_PATROL_WB        (1u << 4)
#define ARD_SCRUB_INFO_WB_FULL          (1u << 5)
#define ARD_REG_SCRUB_CUR               0x95Cu /* walker position */
#define ARD_REG_SCRUB_WB_CNT            0x960u /* [15:0] sent, [31:16] dropped */
#define ARD_REG_SCRUB_ERR_CNT           0x964u /* [15:0] CE lines, [31:16] UE lines */
#define ARD_REG_ECC_INIT_CTRL           0x968u /* WO */
#define ARD_ECC_INIT_CTRL_START         (1u << 0)
#define ARD_REG_SCRUB_PASS_TIME         0x96Cu /* units of 65536 cycles */
#define ARD_REG_SCRUB_DEMAND_CNT        0x970u /* [15:0] scheduled, [31:16] skipped */

/* DFI sequencer: initialization list, run-time MRS, updates (ard_dfi_seq) */
#define ARD_REG_INIT_CTRL               0xA00u /* WO */
#define ARD_INIT_CTRL_START             (1u << 0)
#define ARD_INIT_CTRL_MRS               (1u << 1)
#define ARD_INIT_CTRL_MPR               (1u << 2)
#define ARD_REG_INIT_STATUS             0xA04u /* RO */
#define ARD_INIT_STATUS_DONE            (1u << 0)
#define ARD_INIT_STATUS_BUSY            (1u << 1)
#define ARD_INIT_STATUS_SKIPPED         (1u << 2)
#define ARD_INIT_STATUS_PHY_DONE        (1u << 3)
#define ARD_INIT_STATUS_STEP_MASK       0x000000F0u
#define ARD_INIT_STATUS_STEP_SHIFT      4u
#define ARD_INIT_STATUS_MRS_BUSY        (1u << 8)
#define ARD_INIT_STATUS_MRS_ACK         (1u << 9)
#define ARD_INIT_STATUS_PHYUPD          (1u << 10)
#define ARD_INIT_STATUS_CTRLUPD         (1u << 11)
#define ARD_INIT_STATUS_RESET_N         (1u << 12)
#define ARD_INIT_STATUS_MPR_BUSY        (1u << 13)
#define ARD_INIT_STATUS_MPR_DONE        (1u << 14)
#define ARD_INIT_STATUS_MRS_REFUSED     (1u << 15) /* MRS_CMD to MR3 with A2 (MPR mode) */
#define ARD_INIT_STATUS_CKE_MASK        0x000F0000u
#define ARD_INIT_STATUS_CKE_SHIFT       16u
#define ARD_INIT_STATUS_MPR_REFUSED     (1u << 20) /* server-ddr5: no MPR read */
#define ARD_REG_MRS_CMD                 0xA08u
#define ARD_MRS_CMD_OP_MASK             0x0003FFFFu
#define ARD_MRS_CMD_OP_SHIFT            0u
#define ARD_MRS_CMD_MR_MASK             0x001C0000u
#define ARD_MRS_CMD_MR_SHIFT            18u
#define ARD_MRS_CMD_RANK_MASK           0x03000000u
#define ARD_MRS_CMD_RANK_SHIFT          24u
#define ARD_MRS_CMD_CH_MASK             0x30000000u /* two channels: 0 = both */
#define ARD_MRS_CMD_CH_SHIFT            28u
#define ARD_MR_RCW                      7u     /* MR7: RDIMM register control word */
#define ARD_REG_UPD_CTRL                0xA0Cu
#define ARD_UPD_CTRL_PREA_MASK          0x0000000Fu /* per PHY update type */
#define ARD_UPD_CTRL_PREA_SHIFT         0u
#define ARD_UPD_CTRL_SRX                (1u << 4)
#define ARD_REG_CTRLUPD_INTERVAL        0xA30u
#define ARD_REG_MPR_CMD                 0xA34u /* MPR read: MR3, location, rank */
#define ARD_MPR_CMD_MR3_MASK            0x0003FFFFu /* MR3 op code (A2 set/cleared by hw) */
#define ARD_MPR_CMD_MR3_SHIFT           0u
#define ARD_MPR_CMD_LOC_MASK            0x00300000u /* MPR location (BA1:BA0 of the RD) */
#define ARD_MPR_CMD_LOC_SHIFT           20u
#define ARD_MPR_CMD_RANK_MASK           0x03000000u
#define ARD_MPR_CMD_RANK_SHIFT          24u
#define ARD_REG_MPR_DATA                0xA38u /* RO */
#define ARD_MPR_DATA_VALUE_MASK         0x000000FFu /* DQ0, bit 7 = UI0 */
#define ARD_MPR_DATA_VALUE_SHIFT        0u
#define ARD_MPR_DATA_DIFF               (1u << 8)  /* a pin differs from DQ0 */
#define ARD_MPR_DATA_TMO                (1u << 9)  /* no read data valid */
#define ARD_MPR_DATA_VALID              (1u << 31)
#define ARD_INIT_STEPS                  16u
#define ARD_REG_INIT_STEP_OP(n)         (0xA80u + 8u * (uint32_t)(n))
#define ARD_REG_INIT_STEP_ARG(n)        (0xA84u + 8u * (uint32_t)(n))
#define ARD_INIT_OP_MASK                0x0000000Fu
#define ARD_INIT_OP_MR_MASK             0x00000070u
#define ARD_INIT_OP_MR_SHIFT            4u
#define ARD_INIT_OP_RANK_MASK           0x00000F00u /* 0: every populated rank */
#define ARD_INIT_OP_RANK_SHIFT          8u
#define ARD_INIT_OP_NCK                 (1u << 12)  /* WAIT counts nCK */
#define ARD_INIT_OP_END                 0u
#define ARD_INIT_OP_RESET_LOW           1u     /* RESET_n and CKE low */
#define ARD_INIT_OP_RESET_HIGH          2u
#define ARD_INIT_OP_CKE_LOW             3u
#define ARD_INIT_OP_CKE_HIGH            4u
#define ARD_INIT_OP_MRS                 5u
#define ARD_INIT_OP_ZQCL                6u
#define ARD_INIT_OP_WAIT                7u
#define ARD_INIT_OP_RCW                 8u
#define ARD_INIT_OP_DFI_HS              9u
#define ARD_DFI_HS_LOW_FIRST            (1u << 0)   /* ARG of DFI_HS */

/* Safety supervisor: handshake timeouts (cycles, [23:0], 0 = off) */
#define ARD_REG_TMO_INIT                0xA10u
#define ARD_REG_TMO_CTRLUPD             0xA14u
#define ARD_REG_TMO_PHYUPD              0xA18u /* type 0 */
/* 0xA1C reserved: the low-power acknowledge timeout is REF_LP[31:16] */
#define ARD_REG_TMO_PHYUPD_T(t)         ((t) == 0u ? 0xA18u : (0xA1Cu + 4u * (uint32_t)(t)))
#define ARD_REG_TMO_PHYUPD_RESP         0xA2Cu

/* Watchdogs (cycles, [23:0], 0 = off) */
#define ARD_REG_WDOG_PORT               0xB00u
#define ARD_REG_WDOG_REFRESH            0xB04u
#define ARD_REG_WDOG_PROGRESS           0xB08u
#define ARD_REG_WDOG_PORT_INFO          0xB0Cu /* RO */
#define ARD_WDOG_INFO_ID_MASK           0x0000FFFFu
#define ARD_WDOG_INFO_ID_SHIFT          0u
#define ARD_WDOG_INFO_PORT_MASK         0x00030000u
#define ARD_WDOG_INFO_PORT_SHIFT        16u
#define ARD_WDOG_INFO_WRITE             (1u << 18)
#define ARD_WDOG_INFO_VALID             (1u << 31)

/* Fail-safe state after a fatal fault (doc/units/safety.rst, "Fail-safe") */
#define ARD_REG_FAILSAFE_CTRL           0xB40u
#define ARD_FAILSAFE_CTRL_EN            (1u << 0)   /* reset 1: a fatal fault never hangs */
#define ARD_REG_FAILSAFE_DRAIN          0xB44u      /* [23:0] cycles, reset 1024 */
#define ARD_REG_FAILSAFE_CMD            0xB48u      /* WO */
#define ARD_FAILSAFE_CMD_SOFT_RESET     (1u << 0)   /* reset the back end (in the fail-safe) */
#define ARD_FAILSAFE_CMD_RELEASE        (1u << 1)   /* leave the fail-safe */
#define ARD_REG_FAILSAFE                0xB4Cu      /* RO status */
#define ARD_FAILSAFE_STATE_MASK         0x00000003u
#define ARD_FAILSAFE_STATE_SHIFT        0u
#define ARD_FAILSAFE_STATE_OFF          0u
#define ARD_FAILSAFE_STATE_DRAIN        1u
#define ARD_FAILSAFE_STATE_ACTIVE       2u
#define ARD_FAILSAFE_SOFT_RESET         (1u << 2)   /* soft reset in progress */
#define ARD_FAILSAFE_RESET_DONE         (1u << 3)   /* soft reset done since the entry */
#define ARD_FAILSAFE_PORTS_IDLE         (1u << 4)   /* no AXI transaction outstanding */
#define ARD_FAILSAFE_REFUSED            (1u << 5)   /* the last release was refused */
#define ARD_FAILSAFE_CAUSE_MASK         0x00001F00u /* fault source of the entry */
#define ARD_FAILSAFE_CAUSE_SHIFT        8u
#define ARD_FAILSAFE_CAUSE_VALID        (1u << 15)
#define ARD_FAILSAFE_ENTRIES_MASK       0x00FF0000u
#define ARD_FAILSAFE_ENTRIES_SHIFT      16u
#define ARD_REG_FAILSAFE_TIME           0xB50u      /* RO: cycle count at the fatal fault */
#define ARD_REG_FAILSAFE_COUNT          0xB54u      /* RO: transactions answered */
/* Secure regions and exclusive monitor (0xC00-0xCFC) */
#define ARD_REG_SEC_CTRL                0xC00u /* RW, ignored once locked */
#define ARD_SEC_CTRL_EN                 (1u << 0)   /* the filters check requests */
#define ARD_SEC_CTRL_DECERR             (1u << 1)   /* denied: DECERR (0: SLVERR) */
#define ARD_SEC_CTRL_BG_SHIFT           4u          /* [7:4] background permissions */
#define ARD_SEC_CTRL_BG_MASK            0x000000F0u
#define ARD_REG_SEC_LOCK                0xC04u /* WO: 1 locks SEC_CTRL and the regions */
#define ARD_SEC_LOCK                    (1u << 0)
#define ARD_REG_SEC_STATUS              0xC08u /* RO */
#define ARD_SEC_ST_LOCKED               (1u << 0)
#define ARD_SEC_ST_FIRST                (1u << 1)   /* a first denial is logged */
#define ARD_SEC_ST_LAST                 (1u << 2)   /* a latest denial is logged */
#define ARD_REG_SEC_DENY_COUNT          0xC0Cu /* RO, saturating */
#define ARD_REG_SEC_FIRST_INFO          0xC10u /* RO */
#define ARD_REG_SEC_FIRST_ADDR_LO       0xC14u /* RO: AxADDR[31:0] */
#define ARD_REG_SEC_FIRST_ADDR_HI       0xC18u /* RO: [7:0] AxADDR[39:32] */
#define ARD_REG_SEC_LOG_CTRL            0xC1Cu /* WO */
#define ARD_SEC_LOG_CLEAR               (1u << 0)   /* log and denial count to zero */
#define ARD_SEC_EXCL_CLEAR              (1u << 1)   /* exclusive counters to zero */
#define ARD_REG_SEC_LAST_INFO           0xC20u /* RO */
#define ARD_REG_SEC_LAST_ADDR_LO        0xC24u /* RO */
#define ARD_REG_SEC_LAST_ADDR_HI        0xC28u /* RO */
#define ARD_SEC_INFO_ID_MASK            0x0000FFFFu
#define ARD_SEC_INFO_ID_SHIFT           0u
#define ARD_SEC_INFO_PORT_MASK          0x00030000u
#define ARD_SEC_INFO_PORT_SHIFT         16u
#define ARD_SEC_INFO_WRITE              (1u << 18)
#define ARD_SEC_INFO_PROT_MASK          0x00700000u /* AxPROT */
#define ARD_SEC_INFO_PROT_SHIFT         20u
#define ARD_SEC_INFO_VALID              (1u << 31)
#define ARD_REG_EXCL_PASS_COUNT         0xC30u /* RO: exclusive writes answered EXOKAY */
#define ARD_REG_EXCL_FAIL_COUNT         0xC34u /* RO: exclusive writes answered OKAY */
/* Region r (0..7; regions above the configuration's count read 0): 4 KB pages */
#define ARD_SEC_NUM_REGIONS_MAX         8u
#define ARD_REG_SEC_RGN_BASE(r)         (0xC80u + 16u * (uint32_t)(r)) /* [27:0] AxADDR[39:12] */
#define ARD_REG_SEC_RGN_LIMIT(r)        (0xC84u + 16u * (uint32_t)(r)) /* last page, inclusive */
#define ARD_REG_SEC_RGN_ATTR(r)         (0xC88u + 16u * (uint32_t)(r))
#define ARD_SEC_ATTR_EN                 (1u << 0)
#define ARD_SEC_ATTR_PERM_SHIFT         1u          /* [4:1] ARD_SEC_PERM_* */
#define ARD_SEC_ATTR_PORTS_SHIFT        8u          /* [11:8] ports the region applies to */
#define ARD_SEC_PERM_S_RD               (1u << 0)   /* secure read (AxPROT[1] = 0) */
#define ARD_SEC_PERM_S_WR               (1u << 1)
#define ARD_SEC_PERM_NS_RD              (1u << 2)   /* non-secure read (AxPROT[1] = 1) */
#define ARD_SEC_PERM_NS_WR              (1u << 3)
#define ARD_SEC_PAGE_SHIFT              12u

#endif /* ARD_REGS_H */
