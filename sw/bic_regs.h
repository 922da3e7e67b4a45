#ifndef BIC_REGS_H
#define BIC_REGS_H

/* Byte offsets on the 32-bit APB port. Pointers and bases are in 512-byte units. */

#define BIC_ID                 0x000u
#define BIC_CTRL               0x004u
#define BIC_CMD                0x008u
#define BIC_STATUS             0x00Cu
#define BIC_HOST_PAGES         0x010u
#define BIC_DRAM_PAGES         0x014u
#define BIC_META_BASE          0x018u
#define BIC_FRAME_RESERVE      0x020u
#define BIC_FRAME_LOW_WM       0x024u
#define BIC_FRAME_HIGH_WM      0x028u
#define BIC_EXT_LOW_WM         0x02Cu
#define BIC_EPOCH_LEN          0x030u
#define BIC_THRESH             0x034u
#define BIC_CAP                0x038u
#define BIC_CAP_INTERVAL       0x03Cu
#define BIC_ERR_COUNT          0x300u
#define BIC_ERR_CLEAR          0x304u
#define BIC_ERR_FIRST          0x310u
#define BIC_ERR_LAST           0x320u
#define BIC_IRQ_STATUS         0x340u
#define BIC_IRQ_ENABLE         0x344u

/* pool p (see BIC_POOL_*) */
#define BIC_POOL_BASE(p)       (0x040u + 16u * (p))
#define BIC_POOL_COUNT(p)      (0x044u + 16u * (p))
#define BIC_POOL_STACK_BASE(p) (0x048u + 16u * (p))
#define BIC_POOL_FREE(p)       (0x100u + 16u * (p))
#define BIC_POOL_DEPTH(p)      (0x104u + 16u * (p))
#define BIC_POOL_BUMP(p)       (0x108u + 16u * (p))
#define BIC_POOL_CACHED(p)     (0x10Cu + 16u * (p))

/* statistics counter n (see BIC_STAT_*), 48 bits, read STAT_LO(n) first because it latches
   the high bits for STAT_HI(n) */
#define BIC_STAT_LO(n)         (0x200u + 8u * (n))
#define BIC_STAT_HI(n)         (0x204u + 8u * (n))

/* error record words, relative to BIC_ERR_FIRST or BIC_ERR_LAST */
#define BIC_ERR_REC_CAUSE      0x0u
#define BIC_ERR_REC_ADDR_LO    0x4u
#define BIC_ERR_REC_ADDR_HI    0x8u

/* ID, release MAJOR.MINOR */
#define BIC_ID_MINOR_SHIFT     0
#define BIC_ID_MINOR_MASK      (0xFu << 0)
#define BIC_ID_MAJOR_SHIFT     4
#define BIC_ID_MAJOR_MASK      (0xFu << 4)
#define BIC_ID_PART_SHIFT      8
#define BIC_ID_PART_MASK       (0xFFFFFFu << 8)
#define BIC_ID_PART            0x424943u
#define BIC_ID_MAJOR           1u
#define BIC_ID_MINOR           0u
#define BIC_ID_VALUE           0x42494310u

/* CTRL */
#define BIC_CTRL_ENABLE        (1u << 0)

/* CMD, write 1 to start */
#define BIC_CMD_INIT           (1u << 0)
#define BIC_CMD_FLUSH          (1u << 1)

/* STATUS */
#define BIC_STATUS_IDLE        (1u << 0)
#define BIC_STATUS_INITIALIZED (1u << 1)
#define BIC_STATUS_INIT_BUSY   (1u << 2)
#define BIC_STATUS_FLUSH_BUSY  (1u << 3)
#define BIC_STATUS_FATAL       (1u << 4)
#define BIC_STATUS_INIT_CFG_ERR (1u << 5)
#define BIC_STATUS_INIT_MEM_ERR (1u << 6)

/* field masks of the layout and policy registers */
#define BIC_HOST_PAGES_MASK    0x07FFFFFFu
#define BIC_DRAM_PAGES_MASK    0x01FFFFFFu
#define BIC_PTR_MASK           0x07FFFFFFu
#define BIC_COUNT_MASK         0x0FFFFFFFu
#define BIC_HOST_PAGES_MIN     256u
#define BIC_HOST_PAGES_MAX     (1u << 26)
#define BIC_DRAM_PAGES_MIN     256u
#define BIC_DRAM_PAGES_MAX     (1u << 24)
#define BIC_FRAMES_MIN         16u

/* THRESH */
#define BIC_THRESH_PROMOTE_SHIFT 0
#define BIC_THRESH_PROMOTE_MASK  (0x3Fu << 0)
#define BIC_THRESH_DEMOTE_SHIFT  8
#define BIC_THRESH_DEMOTE_MASK   (0x3Fu << 8)

/* CAP */
#define BIC_CAP_BEATS_MASK     0x0000FFFFu
#define BIC_CAP_UNLIMITED      (1u << 31)
#define BIC_CAP_INTERVAL_MASK  0x0000FFFFu

/* ERR_COUNT */
#define BIC_ERR_COUNT_MASK     0x0000FFFFu
#define BIC_ERR_COUNT_OVERFLOW (1u << 31)

/* ERR_CLEAR */
#define BIC_ERR_CLEAR_ALL      (1u << 0)

/* error record cause word */
#define BIC_ERR_REC_CAUSE_MASK 0x0000001Fu
#define BIC_ERR_REC_VALID      (1u << 8)
#define BIC_ERR_REC_ID_SHIFT   16
#define BIC_ERR_REC_ID_MASK    (0xFFFFu << 16)
#define BIC_ERR_REC_ADDR_HI_MASK 0x0000003Fu

/* error causes */
#define BIC_ERR_NONE           0u
#define BIC_ERR_BURST          1u
#define BIC_ERR_RANGE          2u
#define BIC_ERR_DISABLED       3u
#define BIC_ERR_META           4u
#define BIC_ERR_META_FILL      5u
#define BIC_ERR_HOST_MEM       6u
#define BIC_ERR_STREAM         7u
#define BIC_ERR_ALLOC          8u
#define BIC_ERR_CMD_REFUSED    9u
#define BIC_ERR_INIT_CFG       10u
#define BIC_ERR_MIG_MEM        11u
#define BIC_ERR_FATAL_WB       12u
#define BIC_ERR_FATAL_SPILL    13u
#define BIC_ERR_FATAL_REFILL   14u
#define BIC_ERR_FATAL_STATE    15u

/* id of an ERR_CMD_REFUSED record: the refused request */
#define BIC_REFUSED_INIT       (1u << 0)
#define BIC_REFUSED_FLUSH      (1u << 1)
#define BIC_REFUSED_ENABLE     (1u << 2)

/* id of an ERR_INIT_CFG record: the failed checks */
#define BIC_INIT_BAD_HOST_PAGES  (1u << 0)
#define BIC_INIT_BAD_DRAM_PAGES  (1u << 1)
#define BIC_INIT_BAD_FRAME_ALIGN (1u << 2)
#define BIC_INIT_FEW_FRAMES      (1u << 3)
#define BIC_INIT_BAD_META        (1u << 4)
#define BIC_INIT_BAD_POOL        (1u << 5)
#define BIC_INIT_BAD_STACK       (1u << 6)
#define BIC_INIT_CLEAR_MEM       (1u << 15)

/* IRQ_STATUS and IRQ_ENABLE */
#define BIC_IRQ_ALLOC_FAIL     (1u << 0)
#define BIC_IRQ_ERROR          (1u << 1)
#define BIC_IRQ_FATAL          (1u << 2)
#define BIC_IRQ_CMD_DONE       (1u << 3)
#define BIC_IRQ_DECODE         (1u << 4)
#define BIC_IRQ_ALL            0x1Fu

/* pools */
#define BIC_POOL_FRAME         0u
#define BIC_POOL_E512          1u
#define BIC_POOL_E1K           2u
#define BIC_POOL_E1K5          3u
#define BIC_POOL_E2K           4u
#define BIC_POOL_E3K           5u
#define BIC_POOLS              6u

/* statistics counters */
#define BIC_STAT_RD_ZERO       0u
#define BIC_STAT_RD_HOT        1u
#define BIC_STAT_RD_COLD       2u
#define BIC_STAT_WR_ZERO       3u
#define BIC_STAT_WR_HOT        4u
#define BIC_STAT_WR_COLD       5u
#define BIC_STAT_META_HIT      6u
#define BIC_STAT_META_MISS     7u
#define BIC_STAT_META_WB       8u
#define BIC_STAT_ZERO_FILL     9u
#define BIC_STAT_PROMOTE       10u
#define BIC_STAT_DEMOTE        11u
#define BIC_STAT_ABORT_WRITE   12u
#define BIC_STAT_ABORT_ERROR   13u
#define BIC_STAT_ALLOC_FAIL    14u
#define BIC_STAT_ENC_IN        15u
#define BIC_STAT_ENC_OUT       16u
#define BIC_STAT_DEC_IN        17u
#define BIC_STAT_DEC_OUT       18u
#define BIC_STAT_DEC_ERR       19u
#define BIC_STAT_MIG_BEATS     20u
#define BIC_STAT_HOST_ERR      21u
#define BIC_STATS              22u
#define BIC_STAT_HI_MASK       0x0000FFFFu

/* ENC_IN, ENC_OUT, DEC_IN and DEC_OUT count 64-byte lines, not bytes */
#define BIC_STAT_UNIT_BYTES    64u

#endif
