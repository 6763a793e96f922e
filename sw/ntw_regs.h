#ifndef NTW_REGS_H
#define NTW_REGS_H

/* register offsets */
#define NTW_ID                   0x000u
#define NTW_BUILD                0x004u
#define NTW_DEVMEM_BASE_LO       0x010u
#define NTW_DEVMEM_BASE_HI       0x014u
#define NTW_DEVMEM_SIZE_LO       0x018u
#define NTW_DEVMEM_SIZE_HI       0x01Cu
#define NTW_BIAS_TABLE_BASE_LO   0x020u
#define NTW_BIAS_TABLE_BASE_HI   0x024u
#define NTW_RANGE_START_LO       0x030u
#define NTW_RANGE_START_HI       0x034u
#define NTW_RANGE_END_LO         0x038u
#define NTW_RANGE_END_HI         0x03Cu
#define NTW_RANGE_CMD            0x040u
#define NTW_RANGE_STATUS         0x044u
#define NTW_FLIP_PAGE_LO         0x050u
#define NTW_FLIP_PAGE_HI         0x054u
#define NTW_FLIP_CMD             0x058u
#define NTW_FLIP_STATUS          0x05Cu
#define NTW_IRQ_STATUS           0x060u
#define NTW_IRQ_ENABLE           0x064u
#define NTW_ERR_STATUS           0x080u
#define NTW_ERR_RECORD0          0x084u
#define NTW_ERR_RECORD1          0x088u
#define NTW_ERR_POP              0x08Cu
#define NTW_CNT_CTRL             0x0F0u

/* event counters, low half at the offset and high half at offset + 4 */
#define NTW_CNT_READ             0x100u
#define NTW_CNT_WRITE            0x108u
#define NTW_CNT_ATOMIC           0x110u
#define NTW_CNT_HIT              0x118u
#define NTW_CNT_MISS             0x120u
#define NTW_CNT_HOST_MSG         0x128u
#define NTW_CNT_SNOOP            0x130u
#define NTW_CNT_FLIP             0x138u
#define NTW_CNT_ECC_CE           0x140u
#define NTW_CNT_ECC_UE           0x148u
#define NTW_CNT_FLIP_ABORT       0x150u
#define NTW_CNT_HI               0x004u

/* histograms: group sizes 1 to 8, chain buckets 0 to 4 */
#define NTW_CNT_GROUP(size)      (0x180u + 8u * ((unsigned)(size) - 1u))
#define NTW_CNT_GROUP_SIZES      8u
#define NTW_CNT_CHAIN(bucket)    (0x1C0u + 8u * (unsigned)(bucket))
#define NTW_CNT_CHAIN_BUCKETS    5u

/* ID */
#define NTW_ID_REVISION_SHIFT    0u
#define NTW_ID_REVISION_MASK     0x000000FFu
#define NTW_ID_MAGIC_SHIFT       8u
#define NTW_ID_MAGIC_MASK        0xFFFFFF00u
#define NTW_ID_MAGIC_VALUE       0x4E5457u
#define NTW_ID_REVISION_VALUE    0x01u

/* BUILD */
#define NTW_BUILD_PORTS_SHIFT    0u
#define NTW_BUILD_PORTS_MASK     0x000000FFu
#define NTW_BUILD_BANKS_SHIFT    8u
#define NTW_BUILD_BANKS_MASK     0x0000FF00u
#define NTW_BUILD_WAYS_SHIFT     16u
#define NTW_BUILD_WAYS_MASK      0x00FF0000u
#define NTW_BUILD_MSHRS_SHIFT    24u
#define NTW_BUILD_MSHRS_MASK     0xFF000000u

/* address halves: page-aligned window and flip page, line-aligned table and range */
#define NTW_ADDR_HI_SHIFT        0u
#define NTW_ADDR_HI_MASK         0x0000FFFFu
#define NTW_PAGE_LO_SHIFT        12u
#define NTW_PAGE_LO_MASK         0xFFFFF000u
#define NTW_LINE_LO_SHIFT        6u
#define NTW_LINE_LO_MASK         0xFFFFFFC0u

/* RANGE_CMD and RANGE_STATUS */
#define NTW_RANGE_CMD_GO_SHIFT          0u
#define NTW_RANGE_CMD_GO_MASK           0x00000001u
#define NTW_RANGE_CMD_INVALIDATE_SHIFT  1u
#define NTW_RANGE_CMD_INVALIDATE_MASK   0x00000002u
#define NTW_RANGE_STATUS_BUSY_SHIFT     0u
#define NTW_RANGE_STATUS_BUSY_MASK      0x00000001u

/* FLIP_CMD and FLIP_STATUS */
#define NTW_FLIP_CMD_GO_SHIFT           0u
#define NTW_FLIP_CMD_GO_MASK            0x00000001u
#define NTW_FLIP_CMD_TO_DEVICE_SHIFT    1u
#define NTW_FLIP_CMD_TO_DEVICE_MASK     0x00000002u
#define NTW_FLIP_STATUS_BUSY_SHIFT      0u
#define NTW_FLIP_STATUS_BUSY_MASK       0x00000001u
#define NTW_FLIP_STATUS_DONE_SHIFT      1u
#define NTW_FLIP_STATUS_DONE_MASK       0x00000002u
#define NTW_FLIP_STATUS_REFUSED_SHIFT   2u
#define NTW_FLIP_STATUS_REFUSED_MASK    0x00000004u
#define NTW_FLIP_STATUS_ABORTED_SHIFT   3u
#define NTW_FLIP_STATUS_ABORTED_MASK    0x00000008u

/* IRQ_STATUS and IRQ_ENABLE */
#define NTW_IRQ_ERR_SHIFT               0u
#define NTW_IRQ_ERR_MASK                0x00000001u
#define NTW_IRQ_RANGE_DONE_SHIFT        1u
#define NTW_IRQ_RANGE_DONE_MASK         0x00000002u
#define NTW_IRQ_FLIP_DONE_SHIFT         2u
#define NTW_IRQ_FLIP_DONE_MASK          0x00000004u

/* ERR_STATUS, ERR_RECORD0, ERR_RECORD1 and ERR_POP */
#define NTW_ERR_STATUS_COUNT_SHIFT      0u
#define NTW_ERR_STATUS_COUNT_MASK       0x0000001Fu
#define NTW_ERR_STATUS_OVERFLOW_SHIFT   8u
#define NTW_ERR_STATUS_OVERFLOW_MASK    0x00000100u
#define NTW_ERR_RECORD0_TYPE_SHIFT      0u
#define NTW_ERR_RECORD0_TYPE_MASK       0x00000007u
#define NTW_ERR_RECORD0_BANK_SHIFT      4u
#define NTW_ERR_RECORD0_BANK_MASK       0x000000F0u
#define NTW_ERR_RECORD0_WAY_SHIFT       8u
#define NTW_ERR_RECORD0_WAY_MASK        0x00000F00u
#define NTW_ERR_RECORD0_WORD_SHIFT      12u
#define NTW_ERR_RECORD0_WORD_MASK       0x00007000u
#define NTW_ERR_RECORD0_SET_SHIFT       16u
#define NTW_ERR_RECORD0_SET_MASK        0x00FF0000u
#define NTW_ERR_RECORD0_VALID_SHIFT     31u
#define NTW_ERR_RECORD0_VALID_MASK      0x80000000u
#define NTW_ERR_RECORD1_SYNDROME_SHIFT  0u
#define NTW_ERR_RECORD1_SYNDROME_MASK   0x000000FFu
#define NTW_ERR_POP_POP_MASK            0x00000001u
#define NTW_ERR_LOG_DEPTH               16u

/* error record types */
#define NTW_ERR_DATA_CE                 0u
#define NTW_ERR_DATA_UE                 1u
#define NTW_ERR_TAG_CE                  2u
#define NTW_ERR_TAG_UE                  3u
#define NTW_ERR_AXI_WRITE               4u
#define NTW_ERR_AXI_READ                5u
#define NTW_ERR_HOST_UNEXP              6u
#define NTW_ERR_POISON_IN               7u

/* CNT_CTRL */
#define NTW_CNT_CTRL_CLEAR_MASK         0x00000001u

#endif
