/* ============================================================================
 * mqv_regs.h : Moquegua-VOQ register offsets, fields and resets
 * ============================================================================ */

#ifndef MQV_REGS_H
#define MQV_REGS_H

/*
 * Offsets are bytes from the base of the APB4 slave (32-bit registers, 12-bit
 * addresses). A field is (value >> NAME_SHIFT) & NAME_MASK. Configuration
 * registers are shadowed: a write reaches the shadow, and a write to COMMIT
 * copies every shadow to the active configuration at a slot boundary.
 */

/* ============================================================================
 * Identification, status and control
 * ============================================================================ */

#define MQV_ID_OFFSET                   0x000u
#define MQV_ID_RESET                    0x4D515601u

#define MQV_STATUS_OFFSET               0x004u
#define MQV_STATUS_SYNCED_SHIFT         0u
#define MQV_STATUS_SYNCED_MASK          0x1u
#define MQV_STATUS_ARBITER_EN_SHIFT     1u
#define MQV_STATUS_ARBITER_EN_MASK      0x1u
#define MQV_STATUS_CORE_ID_SHIFT        4u
#define MQV_STATUS_CORE_ID_MASK         0x7u
#define MQV_STATUS_PENDING_SHIFT        8u
#define MQV_STATUS_PENDING_MASK         0x1u

#define MQV_COMMIT_OFFSET               0x008u
#define MQV_COMMIT_RESET                0x00000000u
#define MQV_COMMIT_SLOT_SHIFT           0u
#define MQV_COMMIT_SLOT_MASK            0xFFFFu
#define MQV_COMMIT_AT_SLOT_SHIFT        16u
#define MQV_COMMIT_AT_SLOT_MASK         0x1u
#define MQV_COMMIT_REFUSED_SHIFT        30u
#define MQV_COMMIT_REFUSED_MASK         0x1u
#define MQV_COMMIT_PENDING_SHIFT        31u
#define MQV_COMMIT_PENDING_MASK         0x1u

/* Interrupt status (write 1 to clear) and enable share the bit layout */
#define MQV_IRQ_STATUS_OFFSET           0x00Cu
#define MQV_IRQ_STATUS_RESET            0x00000000u
#define MQV_IRQ_ENABLE_OFFSET           0x010u
#define MQV_IRQ_ENABLE_RESET            0x00000000u
#define MQV_IRQ_SYNC_ERR                0x01u
#define MQV_IRQ_LINK_DOWN               0x02u
#define MQV_IRQ_CRC_ERR                 0x04u
#define MQV_IRQ_CELL_LOST               0x08u
#define MQV_IRQ_REASM_DROP              0x10u
#define MQV_IRQ_ING_DROP                0x20u
#define MQV_IRQ_COMMIT                  0x40u
#define MQV_IRQ_COMMIT_REFUSED          0x80u
#define MQV_IRQ_DIS_LATE                0x100u
#define MQV_IRQ_CRD_STALE               0x200u
#define MQV_IRQ_RESTART                 0x400u
#define MQV_IRQ_ALL                     0x7FFu

#define MQV_CLK_HOLD_OFFSET             0x014u
#define MQV_CLK_HOLD_RESET              0x00000000u
#define MQV_CLK_HOLD_TX_SHIFT           0u
#define MQV_CLK_HOLD_TX_MASK            0xFFu

/* Overload row that the cells sent in the next slot carry */
#define MQV_LOAD_ROW_OFFSET             0x018u
#define MQV_LOAD_ROW_ROW_SHIFT          0u
#define MQV_LOAD_ROW_ROW_MASK           0xFFu

/* ============================================================================
 * Shadow configuration
 * ============================================================================ */

/* VOQ admission threshold of class c, in cells */
#define MQV_VOQ_THRESH_BASE             0x040u
#define MQV_VOQ_THRESH_STRIDE           0x4u
#define MQV_VOQ_THRESH_COUNT            4u
#define MQV_VOQ_THRESH_SHIFT            0u
#define MQV_VOQ_THRESH_MASK             0x3FFFu
#define MQV_VOQ_THRESH_RESET            1024u
#define MQV_VOQ_THRESH_OFFSET(c)        (MQV_VOQ_THRESH_BASE + MQV_VOQ_THRESH_STRIDE * (c))

/* Shared buffer admission threshold of class c, in cells */
#define MQV_SHARED_THRESH_BASE          0x050u
#define MQV_SHARED_THRESH_STRIDE        0x4u
#define MQV_SHARED_THRESH_COUNT         4u
#define MQV_SHARED_THRESH_SHIFT         0u
#define MQV_SHARED_THRESH_MASK          0x3FFFu
#define MQV_SHARED_THRESH0_RESET        7872u
#define MQV_SHARED_THRESH1_RESET        7488u
#define MQV_SHARED_THRESH2_RESET        6912u
#define MQV_SHARED_THRESH3_RESET        6144u
#define MQV_SHARED_THRESH_OFFSET(c)     (MQV_SHARED_THRESH_BASE + MQV_SHARED_THRESH_STRIDE * (c))

/* DRR quantum of port p, in bytes */
#define MQV_DRR_QUANTUM_BASE            0x060u
#define MQV_DRR_QUANTUM_STRIDE          0x4u
#define MQV_DRR_QUANTUM_COUNT           8u
#define MQV_DRR_QUANTUM_SHIFT           0u
#define MQV_DRR_QUANTUM_MASK            0x3FFFu
#define MQV_DRR_QUANTUM_RESET           240u
#define MQV_DRR_QUANTUM_OFFSET(p)       (MQV_DRR_QUANTUM_BASE + MQV_DRR_QUANTUM_STRIDE * (p))

#define MQV_LOSS_TIMEOUT_OFFSET         0x080u
#define MQV_LOSS_TIMEOUT_RESET          48u
#define MQV_LOSS_TIMEOUT_SLOTS_SHIFT    0u
#define MQV_LOSS_TIMEOUT_SLOTS_MASK     0x3FFu

#define MQV_REASM_TIMEOUT_OFFSET        0x084u
#define MQV_REASM_TIMEOUT_RESET         1024u
#define MQV_REASM_TIMEOUT_SLOTS_SHIFT   0u
#define MQV_REASM_TIMEOUT_SLOTS_MASK    0xFFFu

#define MQV_LINK_ERR_OFFSET             0x088u
#define MQV_LINK_ERR_RESET              0x00000404u
#define MQV_LINK_ERR_DOWN_CRC_SHIFT     0u
#define MQV_LINK_ERR_DOWN_CRC_MASK      0xFu
#define MQV_LINK_ERR_UP_GOOD_SHIFT      8u
#define MQV_LINK_ERR_UP_GOOD_MASK       0xFu

#define MQV_TX_ENABLE_OFFSET            0x08Cu
#define MQV_TX_ENABLE_RESET             0xFFu
#define MQV_TX_ENABLE_LINKS_SHIFT       0u
#define MQV_TX_ENABLE_LINKS_MASK        0xFFu

/* Central arbiter and load monitor. A commit is refused when ARB_LEAD is
 * outside 16 to 64 or below ARB_MAX_LAT + 13. */
#define MQV_ARB_LEAD_OFFSET             0x090u
#define MQV_ARB_LEAD_RESET              64u
#define MQV_ARB_LEAD_SLOTS_SHIFT        0u
#define MQV_ARB_LEAD_SLOTS_MASK         0x7Fu
#define MQV_ARB_LEAD_MIN                16u
#define MQV_ARB_LEAD_MAX                64u
#define MQV_ARB_LEAD_MARGIN             13u

#define MQV_ARB_MAX_LAT_OFFSET          0x094u
#define MQV_ARB_MAX_LAT_RESET           40u
#define MQV_ARB_MAX_LAT_SLOTS_SHIFT     0u
#define MQV_ARB_MAX_LAT_SLOTS_MASK      0x3Fu

#define MQV_ARB_SPACING_OFFSET          0x098u
#define MQV_ARB_SPACING_RESET           2u
#define MQV_ARB_SPACING_SLOTS_SHIFT     0u
#define MQV_ARB_SPACING_SLOTS_MASK      0x3Fu

#define MQV_ARB_ROW_AGE_OFFSET          0x09Cu
#define MQV_ARB_ROW_AGE_RESET           16u
#define MQV_ARB_ROW_AGE_SLOTS_SHIFT     0u
#define MQV_ARB_ROW_AGE_SLOTS_MASK      0xFFu

#define MQV_LOAD_THRESH_OFFSET          0x0A0u
#define MQV_LOAD_THRESH_RESET           0x00040008u
#define MQV_LOAD_THRESH_ON_SHIFT        0u
#define MQV_LOAD_THRESH_ON_MASK         0x3FFFu
#define MQV_LOAD_THRESH_OFF_SHIFT       16u
#define MQV_LOAD_THRESH_OFF_MASK        0x3FFFu

/* Credits and the egress credit scheduler. A commit is refused when
 * CRD_WINDOW + CRD_ALLOW of a class is outside 1 to 63, or when
 * 8 x (EGR_PORT_MIN + 40) exceeds the cells of the egress buffer (4096 in
 * the full-size core). */
#define MQV_CRD_FREE_OFFSET             0x01Cu
#define MQV_CRD_FREE_CELLS_SHIFT        0u
#define MQV_CRD_FREE_CELLS_MASK         0x1FFFu

#define MQV_CRD_WINDOW_OFFSET           0x0A4u
#define MQV_CRD_WINDOW_RESET            48u
#define MQV_CRD_WINDOW_CELLS_SHIFT      0u
#define MQV_CRD_WINDOW_CELLS_MASK       0x3Fu
#define MQV_CRD_WINDOW_ALLOW_MIN        1u
#define MQV_CRD_WINDOW_ALLOW_MAX        63u

/* Standing allowance A(c) of class c in bits 8c + 5:8c */
#define MQV_CRD_ALLOW_OFFSET            0x0A8u
#define MQV_CRD_ALLOW_RESET             0x04040404u
#define MQV_CRD_ALLOW_STEP              8u
#define MQV_CRD_ALLOW_MASK              0x3Fu
#define MQV_CRD_ALLOW_SHIFT(c)          (MQV_CRD_ALLOW_STEP * (c))

#define MQV_CTRL_WAIT_OFFSET            0x0ACu
#define MQV_CTRL_WAIT_RESET             16u
#define MQV_CTRL_WAIT_SLOTS_SHIFT       0u
#define MQV_CTRL_WAIT_SLOTS_MASK        0xFFu

/* Grant weight of class c in bits 4c + 3:4c; 0 acts as 1 */
#define MQV_EGR_CLASS_WEIGHT_OFFSET     0x0B0u
#define MQV_EGR_CLASS_WEIGHT_RESET      0x00001111u
#define MQV_EGR_CLASS_WEIGHT_STEP       4u
#define MQV_EGR_CLASS_WEIGHT_MASK       0xFu
#define MQV_EGR_CLASS_WEIGHT_SHIFT(c)   (MQV_EGR_CLASS_WEIGHT_STEP * (c))

/* Grant weight of source x in bits 4x + 3:4x; 0 acts as 1 */
#define MQV_EGR_SRC_WEIGHT_OFFSET       0x0B4u
#define MQV_EGR_SRC_WEIGHT_RESET        0x11111111u
#define MQV_EGR_SRC_WEIGHT_STEP         4u
#define MQV_EGR_SRC_WEIGHT_MASK         0xFu
#define MQV_EGR_SRC_WEIGHT_SHIFT(x)     (MQV_EGR_SRC_WEIGHT_STEP * (x))

/* Share M of each port, in cells */
#define MQV_EGR_PORT_MIN_OFFSET         0x0B8u
#define MQV_EGR_PORT_MIN_RESET          64u
#define MQV_EGR_PORT_MIN_CELLS_SHIFT    0u
#define MQV_EGR_PORT_MIN_CELLS_MASK     0x1FFFu

/* Cap C on the cells charged to a port */
#define MQV_EGR_PORT_CAP_OFFSET         0x0BCu
#define MQV_EGR_PORT_CAP_RESET          1024u
#define MQV_EGR_PORT_CAP_CELLS_SHIFT    0u
#define MQV_EGR_PORT_CAP_CELLS_MASK     0x1FFFu

/* Pacing rate of port p, sixteenths of a byte per slot */
#define MQV_EGR_RATE_BASE               0x0C0u
#define MQV_EGR_RATE_STRIDE             0x4u
#define MQV_EGR_RATE_COUNT              8u
#define MQV_EGR_RATE_SHIFT              0u
#define MQV_EGR_RATE_MASK               0xFFFFu
#define MQV_EGR_RATE_RESET              2083u
#define MQV_EGR_RATE_OFFSET(p)          (MQV_EGR_RATE_BASE + MQV_EGR_RATE_STRIDE * (p))

/* ============================================================================
 * Counters
 * ============================================================================ */

/*
 * Every counter is 48 bits at two words: LO holds bits 31:0 and HI holds bits
 * 47:32 in bits 15:0. Read LO first: it captures HI, and the next read of HI
 * returns the captured bits. Counters are read-only and clear only on reset.
 */
#define MQV_CTR_LO                      0x0u
#define MQV_CTR_HI                      0x4u
#define MQV_CTR_HI_MASK                 0xFFFFu

#define MQV_SYNC_ERR_OFFSET             0x100u

/* Discharge counters, with a HI capture of their own */
#define MQV_DIS_SLOTS_OFFSET            0x120u
#define MQV_DIS_LATE_OFFSET             0x128u
#define MQV_ARB_ORDERS_OFFSET           0x130u

/* IDLE cells sent by link l in discharge slots */
#define MQV_LNK_IDLE_FILL_BASE          0x140u
#define MQV_LNK_IDLE_FILL_STRIDE        0x8u
#define MQV_LNK_IDLE_FILL_COUNT         8u
#define MQV_LNK_IDLE_FILL_OFFSET(l)     (MQV_LNK_IDLE_FILL_BASE + MQV_LNK_IDLE_FILL_STRIDE * (l))

/* Ingress channel c */
#define MQV_ING_BASE                    0x200u
#define MQV_ING_STRIDE                  0x20u
#define MQV_ING_COUNT                   8u
#define MQV_ING_PKT_IN                  0x00u
#define MQV_ING_DROP_ADMIT              0x08u
#define MQV_ING_DROP_TKEEP              0x10u
#define MQV_ING_DROP_OVERSIZE           0x18u
#define MQV_ING_CTR(c, ctr)             (MQV_ING_BASE + MQV_ING_STRIDE * (c) + (ctr))

/* Fabric link l */
#define MQV_LNK_BASE                    0x400u
#define MQV_LNK_STRIDE                  0x40u
#define MQV_LNK_COUNT                   8u
#define MQV_LNK_CELLS_TX                0x00u
#define MQV_LNK_IDLE_TX                 0x08u
#define MQV_LNK_CELLS_RX                0x10u
#define MQV_LNK_IDLE_RX                 0x18u
#define MQV_LNK_CRC_ERR                 0x20u
#define MQV_LNK_MISROUTE                0x28u
#define MQV_LNK_DOWN                    0x30u
#define MQV_LNK_STAGE_DROP              0x38u
#define MQV_LNK_CTR(l, ctr)             (MQV_LNK_BASE + MQV_LNK_STRIDE * (l) + (ctr))

/* Resequencer of source core s */
#define MQV_RSQ_BASE                    0x600u
#define MQV_RSQ_STRIDE                  0x40u
#define MQV_RSQ_COUNT                   8u
#define MQV_RSQ_LOST                    0x00u
#define MQV_RSQ_LATE                    0x08u
#define MQV_RSQ_DUP                     0x10u
#define MQV_RSQ_OUT_OF_WINDOW           0x18u
#define MQV_RSQ_NO_BUFFER               0x20u
#define MQV_RSQ_CTR(s, ctr)             (MQV_RSQ_BASE + MQV_RSQ_STRIDE * (s) + (ctr))

/* Egress port p */
#define MQV_EBM_BASE                    0x800u
#define MQV_EBM_STRIDE                  0x20u
#define MQV_EBM_COUNT                   8u
#define MQV_EBM_PKT_OUT                 0x00u
#define MQV_EBM_DROP_GAP                0x08u
#define MQV_EBM_DROP_TIMEOUT            0x10u
#define MQV_EBM_CTR(p, ctr)             (MQV_EBM_BASE + MQV_EBM_STRIDE * (p) + (ctr))

/* Credit accounting toward OM j */
#define MQV_CRD_BASE                    0x300u
#define MQV_CRD_STRIDE                  0x20u
#define MQV_CRD_COUNT                   8u
#define MQV_CRD_GRANT_RX                0x00u
#define MQV_CRD_STALE_RX                0x08u
#define MQV_CRD_WAKE                    0x10u
#define MQV_CRD_CTR(j, ctr)             (MQV_CRD_BASE + MQV_CRD_STRIDE * (j) + (ctr))

/* Egress credit scheduler, port p */
#define MQV_ECS_BASE                    0x900u
#define MQV_ECS_STRIDE                  0x20u
#define MQV_ECS_COUNT                   8u
#define MQV_ECS_GRANTS                  0x00u
#define MQV_ECS_LENT                    0x08u
#define MQV_ECS_NO_SPACE                0x10u
#define MQV_ECS_CTR(p, ctr)             (MQV_ECS_BASE + MQV_ECS_STRIDE * (p) + (ctr))

/* Egress credit scheduler, source core x */
#define MQV_ECS_SRC_BASE                0xA00u
#define MQV_ECS_SRC_STRIDE              0x10u
#define MQV_ECS_SRC_COUNT               8u
#define MQV_ECS_STALE_RX                0x00u
#define MQV_ECS_WAKE                    0x08u
#define MQV_ECS_SRC_CTR(x, ctr)         (MQV_ECS_SRC_BASE + MQV_ECS_SRC_STRIDE * (x) + (ctr))

/* ============================================================================
 * Power and recovery
 * ============================================================================ */

#define MQV_PWR_STATUS_OFFSET           0x020u
#define MQV_PWR_STATUS_TX_SLEEP_SHIFT   0u
#define MQV_PWR_STATUS_TX_SLEEP_MASK    0xFFu
#define MQV_PWR_STATUS_BANK_EN_SHIFT    8u
#define MQV_PWR_STATUS_BANK_EN_MASK     0xFFu
#define MQV_PWR_STATUS_LOAD_SHIFT       16u
#define MQV_PWR_STATUS_LOAD_MASK        0x7FFu
#define MQV_PWR_STATUS_BANK_SET_SHIFT   28u
#define MQV_PWR_STATUS_BANK_SET_MASK    0x7u

#define MQV_CLK_HOLD_UNIT_OFFSET        0x024u
#define MQV_CLK_HOLD_UNIT_RESET         0x00000000u
#define MQV_CLK_HOLD_UNIT_RX_SHIFT      0u
#define MQV_CLK_HOLD_UNIT_RX_MASK       0xFFu
#define MQV_CLK_HOLD_UNIT_BANK_SHIFT    8u
#define MQV_CLK_HOLD_UNIT_BANK_MASK     0xFFu
#define MQV_CLK_HOLD_UNIT_HOST_SHIFT    16u
#define MQV_CLK_HOLD_UNIT_HOST_MASK     0xFFu
#define MQV_CLK_HOLD_UNIT_ARB_SHIFT     24u
#define MQV_CLK_HOLD_UNIT_ARB_MASK      0x1u

#define MQV_PWR_CTRL_OFFSET             0x0E0u
#define MQV_PWR_CTRL_RESET              0x00000000u
#define MQV_PWR_CTRL_BANK_SLEEP_SHIFT   0u
#define MQV_PWR_CTRL_BANK_SLEEP_MASK    0x1u
#define MQV_PWR_CTRL_LINK_SLEEP_SHIFT   1u
#define MQV_PWR_CTRL_LINK_SLEEP_MASK    0x1u

#define MQV_LINK_SLEEP_OFFSET           0x0E4u
#define MQV_LINK_SLEEP_RESET            0x00DE0208u
#define MQV_LINK_SLEEP_IDLE_SHIFT       0u
#define MQV_LINK_SLEEP_IDLE_MASK        0xFFu
#define MQV_LINK_SLEEP_WAKE_SHIFT       8u
#define MQV_LINK_SLEEP_WAKE_MASK        0x3u
#define MQV_LINK_SLEEP_LEVEL_SHIFT      16u
#define MQV_LINK_SLEEP_LEVEL_MASK       0x7FFu

#define MQV_QUIET_OFFSET                0x0E8u
#define MQV_QUIET_RESET                 96u
#define MQV_QUIET_SLOTS_SHIFT           0u
#define MQV_QUIET_SLOTS_MASK            0xFFu

#define MQV_BANK_SLEEP_OFFSET           0x0ECu
#define MQV_BANK_SLEEP_RESET            0x10010C10u
#define MQV_BANK_SLEEP_WAKE_SHIFT       0u
#define MQV_BANK_SLEEP_WAKE_MASK        0x3Fu
#define MQV_BANK_SLEEP_FILL_SHIFT       8u
#define MQV_BANK_SLEEP_FILL_MASK        0x3Fu
#define MQV_BANK_SLEEP_MIN_SHIFT        16u
#define MQV_BANK_SLEEP_MIN_MASK         0xFu
#define MQV_BANK_SLEEP_HOLD_SHIFT       24u
#define MQV_BANK_SLEEP_HOLD_MASK        0xFFu

/* Power counters, with a HI capture of their own */

/* Enabled cycles of ingress bank b */
#define MQV_BANK_EN_CYCLES_BASE         0xB00u
#define MQV_BANK_EN_CYCLES_STRIDE       0x8u
#define MQV_BANK_EN_CYCLES_COUNT        8u
#define MQV_BANK_EN_CYCLES_OFFSET(b)    (MQV_BANK_EN_CYCLES_BASE + MQV_BANK_EN_CYCLES_STRIDE * (b))

/* Sleep of link l */
#define MQV_LNK_PWR_BASE                0xB40u
#define MQV_LNK_PWR_STRIDE              0x20u
#define MQV_LNK_PWR_COUNT               8u
#define MQV_LNK_SLEEP_SLOTS             0x00u
#define MQV_LNK_SLEEP_TX                0x08u
#define MQV_LNK_CTRL_TX                 0x10u
#define MQV_LNK_SLEEP_RX                0x18u
#define MQV_LNK_PWR_CTR(l, ctr)         (MQV_LNK_PWR_BASE + MQV_LNK_PWR_STRIDE * (l) + (ctr))

/* Restarts of source core s */
#define MQV_SRC_RST_BASE                0xC40u
#define MQV_SRC_RST_STRIDE              0x20u
#define MQV_SRC_RST_COUNT               8u
#define MQV_RSQ_QUIET_DROP              0x00u
#define MQV_RSQ_RESTART                 0x08u
#define MQV_LNK_RESTART_RX              0x10u
#define MQV_SRC_RST_CTR(s, ctr)         (MQV_SRC_RST_BASE + MQV_SRC_RST_STRIDE * (s) + (ctr))

/* Cycles in which a host channel waits for a waking bank */
#define MQV_BANK_WAIT_CYCLES            0xD40u

#endif /* MQV_REGS_H */
