/* Olivenite-MBIST register map, as seen by software */

#ifndef OL_REGS_H
#define OL_REGS_H

#define OL_ID_VALUE 0x4F4C0100u

/* Register offsets */
#define OL_REG_ID            0x000u
#define OL_REG_CMD           0x004u
#define OL_REG_STATUS        0x008u
#define OL_REG_IRQ_STATUS    0x00Cu
#define OL_REG_IRQ_ENABLE    0x010u
#define OL_REG_BUDGET        0x014u
#define OL_REG_ALG           0x018u
#define OL_REG_MODE          0x01Cu
#define OL_REG_SOFT_REPAIR   0x020u
#define OL_REG_RET_DELAY     0x024u
#define OL_REG_MEM_SEL       0x028u
#define OL_REG_RELEASE       0x02Cu
#define OL_REG_REFUSED       0x030u
#define OL_REG_VERDICT_LO    0x034u
#define OL_REG_VERDICT_HI    0x038u
#define OL_REG_FIFO_POP      0x03Cu
#define OL_REG_FIFO_MASK_LO  0x040u
#define OL_REG_FIFO_MASK_HI  0x044u
#define OL_REG_FUSE_ERR      0x048u
#define OL_REG_SW_REPAIR     0x04Cu
#define OL_REG_MEM_CFG(m)    (0x080u + 4u * (m))
#define OL_REG_MEM_STATUS    0x100u
#define OL_REG_FF_INFO       0x104u
#define OL_REG_FF_EXP_LO     0x108u
#define OL_REG_FF_EXP_HI     0x10Cu
#define OL_REG_FF_ACT_LO     0x110u
#define OL_REG_FF_ACT_HI     0x114u
#define OL_REG_MISR_LO       0x118u
#define OL_REG_MISR_HI       0x11Cu
#define OL_REG_MISR_EXP_LO   0x120u
#define OL_REG_MISR_EXP_HI   0x124u
#define OL_REG_REPAIR_W0     0x128u
#define OL_REG_REPAIR_W1     0x12Cu
#define OL_REG_UCODE0(e)     (0x200u + 4u * (e))
#define OL_REG_UCODE1(e)     (0x240u + 4u * (e))

/* CMD */
#define OL_CMD_RUN_SHIFT        0
#define OL_CMD_RUN_MASK         0x3u
#define OL_CMD_RUN_PROD         1u
#define OL_CMD_RUN_INFIELD      2u
#define OL_CMD_GROUP_SHIFT      4
#define OL_CMD_GROUP_MASK       0xFu
#define OL_CMD_BIRA             (1u << 8)
#define OL_CMD_LOG              (1u << 9)
#define OL_CMD_RETENTION        (1u << 10)
#define OL_CMD_MISR             (1u << 11)
#define OL_CMD_MISR_CHECK       (1u << 12)
#define OL_CMD_ABORT            (1u << 16)
#define OL_CMD_COMMIT           (1u << 24)

/* STATUS */
#define OL_STATUS_RUN_ACTIVE        (1u << 0)
#define OL_STATUS_RUN_TYPE_SHIFT    1
#define OL_STATUS_RUN_TYPE_MASK     0x3u
#define OL_STATUS_BOOT_PENDING      (1u << 3)
#define OL_STATUS_PROD_PENDING      (1u << 4)
#define OL_STATUS_INFIELD_PENDING   (1u << 5)
#define OL_STATUS_POWER_PENDING     (1u << 8)
#define OL_STATUS_ALG_PENDING       (1u << 9)
#define OL_STATUS_RUNCFG_PENDING    (1u << 10)
#define OL_STATUS_WINDOW_PENDING    (1u << 11)
#define OL_STATUS_SWREP_SHIFT       12
#define OL_STATUS_SWREP_MASK        0x3u
#define OL_STATUS_FIFO_EMPTY        (1u << 16)
#define OL_STATUS_FIFO_COUNT_SHIFT  17
#define OL_STATUS_FIFO_COUNT_MASK   0x1Fu
#define OL_STATUS_FIRST_VALID       (1u << 24)
#define OL_STATUS_FIRST_MEM_SHIFT   28
#define OL_STATUS_FIRST_MEM_MASK    0xFu

/* Software repair status */
#define OL_SWREP_IDLE     0u
#define OL_SWREP_BUSY     1u
#define OL_SWREP_DONE     2u
#define OL_SWREP_REFUSED  3u

/* IRQ_STATUS and IRQ_ENABLE */
#define OL_IRQ_DONE    (1u << 0)
#define OL_IRQ_FAIL    (1u << 1)
#define OL_IRQ_REPAIR  (1u << 2)

/* BUDGET */
#define OL_BUDGET_RESET  0xFFu
#define OL_BUDGET_MASK   0xFFu

/* ALG */
#define OL_ALG_SELECT_SHIFT   0
#define OL_ALG_SELECT_MASK    0x3u
#define OL_ALG_ROM            0u
#define OL_ALG_RAM0           1u
#define OL_ALG_RAM1           2u
#define OL_ALG_RETENTION      3u
#define OL_ALG_BG_SHIFT       2
#define OL_ALG_BG_MASK        0x3u
#define OL_BG_SOLID           0u
#define OL_BG_CHECKER         1u
#define OL_BG_ROW_STRIPE      2u
#define OL_BG_COL_STRIPE      3u
#define OL_ALG_EITHER_DOWN    (1u << 4)

/* MODE */
#define OL_MODE_ROW_FAST            (1u << 0)
#define OL_MODE_INFIELD_GROUP_SHIFT 4
#define OL_MODE_INFIELD_GROUP_MASK  0xFu

/* SOFT_REPAIR */
#define OL_SOFT_REPAIR_ENABLE  (1u << 0)

/* Verdicts, 4 bits per memory in VERDICT_LO and VERDICT_HI */
#define OL_VERDICT_NONE       0u
#define OL_VERDICT_PASS       1u
#define OL_VERDICT_FAIL       2u
#define OL_VERDICT_SKIPPED    3u
#define OL_VERDICT_CANCELLED  4u
#define OL_VERDICT_ABORTED    5u
#define OL_VERDICT_SHIFT(m)   (4u * ((m) & 7u))
#define OL_VERDICT_MASK       0x7u

/* FIFO_POP */
#define OL_FIFO_ADDR_SHIFT     0
#define OL_FIFO_ADDR_MASK      0x1FFFu
#define OL_FIFO_ELEMENT_SHIFT  13
#define OL_FIFO_ELEMENT_MASK   0xFu
#define OL_FIFO_STEP_SHIFT     17
#define OL_FIFO_STEP_MASK      0x3u
#define OL_FIFO_RETENTION      (1u << 19)
#define OL_FIFO_MEM_SHIFT      20
#define OL_FIFO_MEM_MASK       0xFu
#define OL_FIFO_VALID          (1u << 31)

/* SW_REPAIR */
#define OL_SWREP_MEM_SHIFT     0
#define OL_SWREP_MEM_MASK      0xFu
#define OL_SWREP_TARGET_SHIFT  4
#define OL_SWREP_TARGET_MASK   0x3u
#define OL_SWREP_ROW0          0u
#define OL_SWREP_ROW1          1u
#define OL_SWREP_IO            2u
#define OL_SWREP_ROW_ANY       3u
#define OL_SWREP_ENABLE        (1u << 6)
#define OL_SWREP_VALUE_SHIFT   8
#define OL_SWREP_VALUE_MASK    0xFFFu

/* MEM_CFG */
#define OL_MEMCFG_WEIGHT_SHIFT 0
#define OL_MEMCFG_WEIGHT_MASK  0xFu
#define OL_MEMCFG_GROUP_SHIFT  8
#define OL_MEMCFG_GROUP_MASK   0xFu

/* MEM_STATUS */
#define OL_MEMST_VERDICT_SHIFT   0
#define OL_MEMST_VERDICT_MASK    0x7u
#define OL_MEMST_STATE_SHIFT     4
#define OL_MEMST_STATE_MASK      0x7u
#define OL_MEMST_FUSE_ERR        (1u << 9)
#define OL_MEMST_MISR_MATCH      (1u << 10)
#define OL_MEMST_BIRA_DONE       (1u << 11)
#define OL_MEMST_BIRA_REPAIRABLE (1u << 12)
#define OL_MEMST_BIRA_OVERFLOW   (1u << 13)
#define OL_MEMST_SOFT_REPAIRED   (1u << 14)
#define OL_MEMST_SOFT_EXHAUSTED  (1u << 15)

/* Memory states */
#define OL_STATE_SERVICE    0u
#define OL_STATE_CLAIMED    1u
#define OL_STATE_OFFLINE    2u
#define OL_STATE_WINDOW     3u
#define OL_STATE_REPAIRING  4u
#define OL_STATE_DIRTY      5u

/* FF_INFO */
#define OL_FF_ADDR_SHIFT     0
#define OL_FF_ADDR_MASK      0x1FFFu
#define OL_FF_ELEMENT_SHIFT  16
#define OL_FF_ELEMENT_MASK   0xFu
#define OL_FF_STEP_SHIFT     20
#define OL_FF_STEP_MASK      0x3u
#define OL_FF_RETENTION      (1u << 22)
#define OL_FF_VALID          (1u << 31)

/* Microcode word */
#define OL_UC_ORDER_UP       0u
#define OL_UC_ORDER_DOWN     1u
#define OL_UC_ORDER_EITHER   2u
#define OL_UC_COUNT_SHIFT    2
#define OL_UC_LAST           (1u << 4)
#define OL_UC_KIND_READ(k)   (1u << (5 + 2 * (k)))
#define OL_UC_POL_ONE(k)     (1u << (6 + 2 * (k)))

/* Fuse record */
#define OL_FUSE_ROW0_SHIFT     0
#define OL_FUSE_ROW0_EN        (1u << 12)
#define OL_FUSE_ROW1_SHIFT     13
#define OL_FUSE_ROW1_EN        (1u << 25)
#define OL_FUSE_ROW_MASK       0xFFFu
#define OL_FUSE_IO_SHIFT       26
#define OL_FUSE_IO_MASK        0x3Fu
#define OL_FUSE_W1_IO_EN       (1u << 0)
#define OL_FUSE_W1_ZERO_MASK   0x00FFFFFEu
#define OL_FUSE_W1_PARITY_SHIFT 24

#endif
