/* Sarria-NPU register map, fields and completion codes */
#ifndef SN_REGS_H
#define SN_REGS_H

/* Register offsets from the APB base */
#define SN_REG_ID             0x000u
#define SN_REG_VERSION        0x004u
#define SN_REG_CTRL           0x008u
#define SN_REG_STATUS         0x00Cu
#define SN_REG_RING_BASE      0x010u
#define SN_REG_RING_SIZE      0x014u
#define SN_REG_RING_TAIL      0x018u
#define SN_REG_RING_HEAD      0x01Cu
#define SN_REG_IRQ_STATUS     0x020u
#define SN_REG_IRQ_ENABLE     0x024u
#define SN_REG_ERR_CODE       0x028u
#define SN_REG_ERR_DETAIL     0x02Cu
#define SN_REG_ERR_SLOT       0x030u
#define SN_REG_CNT_CYCLES_LO     0x040u
#define SN_REG_CNT_CYCLES_HI     0x044u
#define SN_REG_CNT_BITLINEAR_LO  0x048u
#define SN_REG_CNT_BITLINEAR_HI  0x04Cu
#define SN_REG_CNT_BUSY_LO       0x050u
#define SN_REG_CNT_BUSY_HI       0x054u
#define SN_REG_CNT_RD_BYTES_LO   0x058u
#define SN_REG_CNT_RD_BYTES_HI   0x05Cu
#define SN_REG_CNT_WR_BYTES_LO   0x060u
#define SN_REG_CNT_WR_BYTES_HI   0x064u
#define SN_REG_CTRL1          0x088u
#define SN_REG_STATUS1        0x08Cu
#define SN_REG_RING1_BASE     0x090u
#define SN_REG_RING1_SIZE     0x094u
#define SN_REG_RING1_TAIL     0x098u
#define SN_REG_RING1_HEAD     0x09Cu

/* Ring registers of ring n, 0x80 above those of ring n - 1 */
#define SN_RINGS              2u
#define SN_RING_STRIDE        0x080u
#define SN_REG_RING(reg, n)   ((reg) + (n) * SN_RING_STRIDE)

/* Reset values */
#define SN_ID_VALUE           0x534E5055u
#define SN_VERSION_VALUE      0x00010002u
#define SN_VERSION_MAJOR(v)   (((v) >> 16) & 0xFFFFu)
#define SN_VERSION_MINOR(v)   ((v) & 0xFFFFu)

/* CTRL and CTRL1, CNT_CLEAR in CTRL only */
#define SN_CTRL_ENABLE        (1u << 0)
#define SN_CTRL_ABORT         (1u << 1)
#define SN_CTRL_CNT_CLEAR     (1u << 2)
#define SN_CTRL_LAYER_SWITCH  (1u << 3)

/* STATUS and STATUS1 */
#define SN_STATUS_BUSY        (1u << 0)
#define SN_STATUS_PENDING     (1u << 1)

/* Ring registers */
#define SN_RING_BASE_MASK     0xFFFFFFC0u
#define SN_RING_SIZE_MASK     0x0000FFFFu
#define SN_RING_TAIL_MASK     0x0000FFFFu
#define SN_RING_HEAD_MASK     0x0000FFFFu

/* IRQ_STATUS and IRQ_ENABLE, write 1 to clear in IRQ_STATUS */
#define SN_IRQ_DONE           (1u << 0)
#define SN_IRQ_ERROR          (1u << 1)
#define SN_IRQ_DONE1          (1u << 2)
#define SN_IRQ_ERROR1         (1u << 3)
#define SN_IRQ_DONE_RING(n)   (SN_IRQ_DONE << (2u * (n)))
#define SN_IRQ_ERROR_RING(n)  (SN_IRQ_ERROR << (2u * (n)))
#define SN_IRQ_MASK           0x0000000Fu

/* ERR_CODE, write SN_ERR_VALID to clear the log */
#define SN_ERR_CODE_MASK      0x000000FFu
#define SN_ERR_RING_ERR       (1u << 8)
#define SN_ERR_RING           (1u << 9)
#define SN_ERR_VALID          (1u << 31)
#define SN_ERR_SLOT_MASK      0x0000FFFFu

/* Counters are 48 bits, the high word holds bits 47:32 */
#define SN_CNT_HI_MASK        0x0000FFFFu

/* Job ring slots */
#define SN_SLOT_BYTES         64u
#define SN_SLOT_STATUS_OFFSET 48u

/* Descriptor modes */
#define SN_MODE_GREEDY        0u
#define SN_MODE_SAMPLED       1u
#define SN_MODE_SCORING       2u
#define SN_MODE_BATCH_GREEDY  3u
#define SN_MODE_BATCH_SAMPLED 4u

/* Sequence block of a batched job, at SEQ1 (descriptor byte 44) */
#define SN_DESC_SEQ1_OFFSET   44u
#define SN_SEQ_BLOCK_BYTES    32u
#define SN_SEQ_PN_OFFSET      0u
#define SN_SEQ_TOKENS_OFFSET  4u
#define SN_SEQ_LOGITS_OFFSET  8u
#define SN_SEQ_KV_OFFSET      12u
#define SN_SEQ_RAND_OFFSET    16u

/* Status CODE word: the code, and in a batched job the source of the fault */
#define SN_STATUS_CODE_MASK   0x000000FFu
#define SN_STATUS_SRC_SHIFT   8u
#define SN_STATUS_SRC_MASK    (3u << 8)
#define SN_SRC_SHARED         0u
#define SN_SRC_SEQ0           1u
#define SN_SRC_SEQ1           2u

/* GENERATED of a batched job, one count per sequence */
#define SN_GENERATED_SEQ0(g)  ((g) & 0xFFFFu)
#define SN_GENERATED_SEQ1(g)  (((g) >> 16) & 0xFFFFu)

/* Completion codes */
#define SN_CODE_OK             1u
#define SN_CODE_BAD_DESCRIPTOR 2u
#define SN_CODE_BAD_TOKEN      3u
#define SN_CODE_BAD_TRIT       4u
#define SN_CODE_AXI_SLVERR     5u
#define SN_CODE_AXI_DECERR     6u
#define SN_CODE_ABORTED        7u

#endif /* SN_REGS_H */
