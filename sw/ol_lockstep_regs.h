/* Olivenite lockstep register map, as seen by software */

#ifndef OL_LOCKSTEP_REGS_H
#define OL_LOCKSTEP_REGS_H

/* ID */
#define OL_LS_ID_VALUE        0x4C530102u
#define OL_LS_ID_BLOCK_SHIFT  16
#define OL_LS_ID_BLOCK_MASK   0xFFFFu
#define OL_LS_ID_BLOCK        0x4C53u
#define OL_LS_ID_MAJOR_SHIFT  8
#define OL_LS_ID_MAJOR_MASK   0xFFu
#define OL_LS_ID_MINOR_SHIFT  0
#define OL_LS_ID_MINOR_MASK   0xFFu

/* Register offsets */
#define OL_LS_REG_ID              0x000u
#define OL_LS_REG_CMD             0x004u
#define OL_LS_REG_STATUS          0x008u
#define OL_LS_REG_IRQ_STATUS      0x00Cu
#define OL_LS_REG_IRQ_ENABLE      0x010u
#define OL_LS_REG_INJECT          0x014u
#define OL_LS_REG_BOOT_ADDR       0x020u
#define OL_LS_REG_RETRY           0x024u
#define OL_LS_REG_PROGRESS        0x028u
#define OL_LS_REG_DRAIN_TIMEOUT   0x02Cu
#define OL_LS_REG_REGION_ENABLE   0x030u
#define OL_LS_REG_REGION_BASE(n)  (0x038u + 8u * (n))
#define OL_LS_REG_REGION_MASK(n)  (0x03Cu + 8u * (n))
#define OL_LS_REG_MISMATCHES      0x050u
#define OL_LS_REG_ROLLBACKS       0x054u
#define OL_LS_REG_RECORDS         0x058u
#define OL_LS_REG_FIRST_MASK      0x060u
#define OL_LS_REG_FIRST_CYCLE     0x064u
#define OL_LS_REG_FIRST_PC        0x068u
#define OL_LS_REG_BUS_ERROR       0x070u
#define OL_LS_REG_BUS_ERROR_ADDR  0x074u
#define OL_LS_REG_CKPT_INDEX      0x078u
#define OL_LS_REG_CKPT_DATA       0x07Cu

/* Sizes */
#define OL_LS_REGIONS  2u

/* CMD, exactly one command bit per write */
#define OL_LS_CMD_START   (1u << 0)
#define OL_LS_CMD_STOP    (1u << 1)
#define OL_LS_CMD_RESUME  (1u << 2)
#define OL_LS_CMD_INJECT  (1u << 3)
#define OL_LS_CMD_CLEAR   (1u << 4)

/* STATUS */
#define OL_LS_STATUS_MODE_SHIFT           0
#define OL_LS_STATUS_MODE_MASK            0x3u
#define OL_LS_STATUS_CAUSE_SHIFT          4
#define OL_LS_STATUS_CAUSE_MASK           0xFu
#define OL_LS_STATUS_REFUSAL_SHIFT        8
#define OL_LS_STATUS_REFUSAL_MASK         0xFu
#define OL_LS_STATUS_REPLAY_VALID         (1u << 12)
#define OL_LS_STATUS_BUSY                 (1u << 13)
#define OL_LS_STATUS_INJECT_DONE          (1u << 16)
#define OL_LS_STATUS_INJECT_PASSED        (1u << 17)
#define OL_LS_STATUS_INJECT_MASK_SHIFT    20
#define OL_LS_STATUS_INJECT_MASK_MASK     0xFu

/* Modes */
#define OL_LS_MODE_STOPPED  0u
#define OL_LS_MODE_RUN      1u
#define OL_LS_MODE_RECOVER  2u
#define OL_LS_MODE_FATAL    3u

/* Fatal causes, the first one raised is kept */
#define OL_LS_CAUSE_NONE             0u
#define OL_LS_CAUSE_RETRY            1u
#define OL_LS_CAUSE_CKPT_PARITY      2u
#define OL_LS_CAUSE_QUEUE_PARITY     3u
#define OL_LS_CAUSE_REPLAY_PARITY    4u
#define OL_LS_CAUSE_REPLAY_MISMATCH  5u
#define OL_LS_CAUSE_CONFIG           6u
#define OL_LS_CAUSE_STORE_UNPAIRED   7u
#define OL_LS_CAUSE_DEVICE_RECORD    8u
#define OL_LS_CAUSE_DRAIN_TIMEOUT    9u

/* Refusals, answered with PSLVERR */
#define OL_LS_REFUSE_NONE     0u
#define OL_LS_REFUSE_MODE     1u
#define OL_LS_REFUSE_BUSY     2u
#define OL_LS_REFUSE_COMMAND  3u
#define OL_LS_REFUSE_CONFIG   4u
#define OL_LS_REFUSE_INDEX    5u
#define OL_LS_REFUSE_WINDOW   6u

/* IRQ_STATUS (write one to clear) and IRQ_ENABLE */
#define OL_LS_IRQ_ROLLBACK     (1u << 0)
#define OL_LS_IRQ_FATAL        (1u << 1)
#define OL_LS_IRQ_BUS_ERROR    (1u << 2)
#define OL_LS_IRQ_INJECT_DONE  (1u << 3)

/* INJECT */
#define OL_LS_INJECT_GROUP_SHIFT  0
#define OL_LS_INJECT_GROUP_MASK   0x3u
#define OL_LS_INJECT_BIT_SHIFT    8
#define OL_LS_INJECT_BIT_MASK     0x7Fu

/* Compared groups and their widths in bits */
#define OL_LS_GROUP_FETCH        0u
#define OL_LS_GROUP_DATA         1u
#define OL_LS_GROUP_RETIRE       2u
#define OL_LS_GROUP_STATUS       3u
#define OL_LS_GROUP_FETCH_BITS   33u
#define OL_LS_GROUP_DATA_BITS    72u
#define OL_LS_GROUP_RETIRE_BITS  114u
#define OL_LS_GROUP_STATUS_BITS  2u

/* Configuration, written in STOPPED and FATAL only */
#define OL_LS_BOOT_ADDR_MASK       0xFFFFFFFCu
#define OL_LS_RETRY_MASK           0xFu
#define OL_LS_RETRY_RESET          3u
#define OL_LS_PROGRESS_MASK        0xFFFFu
#define OL_LS_PROGRESS_RESET       256u
#define OL_LS_DRAIN_TIMEOUT_MASK   0xFFFFu
#define OL_LS_DRAIN_TIMEOUT_RESET  1024u
#define OL_LS_REGION_ENABLE(n)     (1u << (n))

/* FIRST_MASK and BUS_ERROR */
#define OL_LS_FIRST_MASK_GROUPS_MASK  0xFu
#define OL_LS_FIRST_MASK_VALID        (1u << 31)
#define OL_LS_BUS_ERROR_COUNT_MASK    0xFFFFu
#define OL_LS_BUS_ERROR_VALID         (1u << 31)

/* CKPT_INDEX: a state word, or the PC */
#define OL_LS_CKPT_INDEX_MASK  0x7Fu
#define OL_LS_CKPT_INDEX_PC    64u

#endif
