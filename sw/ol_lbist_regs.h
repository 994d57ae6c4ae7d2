/* Olivenite logic BIST register map, as seen by software */

#ifndef OL_LBIST_REGS_H
#define OL_LBIST_REGS_H

/* ID */
#define OL_LBIST_ID_VALUE        0x4C420101u
#define OL_LBIST_ID_BLOCK_SHIFT  16
#define OL_LBIST_ID_BLOCK_MASK   0xFFFFu
#define OL_LBIST_ID_BLOCK        0x4C42u
#define OL_LBIST_ID_MAJOR_SHIFT  8
#define OL_LBIST_ID_MAJOR_MASK   0xFFu
#define OL_LBIST_ID_MINOR_SHIFT  0
#define OL_LBIST_ID_MINOR_MASK   0xFFu

/* Register offsets */
#define OL_LBIST_REG_ID           0x000u
#define OL_LBIST_REG_CTRL         0x004u
#define OL_LBIST_REG_STATUS       0x008u
#define OL_LBIST_REG_IRQ_STATUS   0x00Cu
#define OL_LBIST_REG_IRQ_ENABLE   0x010u
#define OL_LBIST_REG_EXT          0x014u
#define OL_LBIST_REG_CFG          0x018u
#define OL_LBIST_REG_RANGE        0x01Cu
#define OL_LBIST_REG_ISO_TIMEOUT  0x020u
#define OL_LBIST_REG_RST_TIMEOUT  0x024u
#define OL_LBIST_REG_MASK(w)      (0x030u + 4u * (w))
#define OL_LBIST_REG_SEED(i)      (0x100u + 16u * (i))
#define OL_LBIST_REG_COUNT(i)     (0x104u + 16u * (i))
#define OL_LBIST_REG_EXPECTED(i)  (0x108u + 16u * (i))
#define OL_LBIST_REG_ACTUAL(i)    (0x10Cu + 16u * (i))

/* Table and mask sizes */
#define OL_LBIST_INTERVALS   16u
#define OL_LBIST_MASK_WORDS  4u

/* CTRL, written as a whole word */
#define OL_LBIST_CTRL_START  (1u << 0)
#define OL_LBIST_CTRL_ABORT  (1u << 1)

/* STATUS */
#define OL_LBIST_STATUS_BUSY                 (1u << 0)
#define OL_LBIST_STATUS_PENDING              (1u << 1)
#define OL_LBIST_STATUS_VERDICT_SHIFT        4
#define OL_LBIST_STATUS_VERDICT_MASK         0x7u
#define OL_LBIST_STATUS_FAIL_VALID           (1u << 8)
#define OL_LBIST_STATUS_FAIL_INTERVAL_SHIFT  12
#define OL_LBIST_STATUS_FAIL_INTERVAL_MASK   0xFu
#define OL_LBIST_STATUS_REFUSAL_SHIFT        16
#define OL_LBIST_STATUS_REFUSAL_MASK         0xFu
#define OL_LBIST_STATUS_ISO_TIMEOUT          (1u << 20)
#define OL_LBIST_STATUS_RST_TIMEOUT          (1u << 21)

/* Verdicts */
#define OL_LBIST_VERDICT_NONE     0u
#define OL_LBIST_VERDICT_PASS     1u
#define OL_LBIST_VERDICT_FAIL     2u
#define OL_LBIST_VERDICT_ABORTED  3u
#define OL_LBIST_VERDICT_TIMEOUT  4u

/* START refusals, the lowest code that applies is reported */
#define OL_LBIST_REFUSE_NONE     0u
#define OL_LBIST_REFUSE_BUSY     1u
#define OL_LBIST_REFUSE_EXT      2u
#define OL_LBIST_REFUSE_PENDING  3u
#define OL_LBIST_REFUSE_ABORT    4u
#define OL_LBIST_REFUSE_LENGTH   5u
#define OL_LBIST_REFUSE_PULSES   6u
#define OL_LBIST_REFUSE_SETTLE   7u
#define OL_LBIST_REFUSE_DIVIDE   8u
#define OL_LBIST_REFUSE_RANGE    9u
#define OL_LBIST_REFUSE_COUNT    10u
#define OL_LBIST_REFUSE_SEED     11u

/* IRQ_STATUS and IRQ_ENABLE */
#define OL_LBIST_IRQ_DONE  (1u << 0)
#define OL_LBIST_IRQ_FAIL  (1u << 1)

/* EXT, written over JTAG only */
#define OL_LBIST_EXT_ENABLE     (1u << 0)
#define OL_LBIST_EXT_ACTIVE     (1u << 1)
#define OL_LBIST_EXT_PROTO_ERR  (1u << 2)
#define OL_LBIST_EXT_TEST_MODE  (1u << 3)

/* CFG */
#define OL_LBIST_CFG_RESET         0x01220080u
#define OL_LBIST_CFG_LENGTH_SHIFT  0
#define OL_LBIST_CFG_LENGTH_MASK   0x1FFFu
#define OL_LBIST_CFG_PULSES_SHIFT  16
#define OL_LBIST_CFG_PULSES_MASK   0x7u
#define OL_LBIST_CFG_SETTLE_SHIFT  20
#define OL_LBIST_CFG_SETTLE_MASK   0x7u
#define OL_LBIST_CFG_DIVIDE_SHIFT  24
#define OL_LBIST_CFG_DIVIDE_MASK   0xFu
#define OL_LBIST_MAX_LENGTH        4096u
#define OL_LBIST_MAX_PULSES        4u

/* RANGE */
#define OL_LBIST_RANGE_FIRST_SHIFT  0
#define OL_LBIST_RANGE_FIRST_MASK   0xFu
#define OL_LBIST_RANGE_LAST_SHIFT   8
#define OL_LBIST_RANGE_LAST_MASK    0xFu

/* ISO_TIMEOUT and RST_TIMEOUT, in cycles of clk_i */
#define OL_LBIST_TIMEOUT_RESET  0x10000u
#define OL_LBIST_TIMEOUT_MASK   0xFFFFFFu

/* COUNT */
#define OL_LBIST_COUNT_MASK  0xFFFFu

#endif
