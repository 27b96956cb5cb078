#ifndef MM_REGS_H
#define MM_REGS_H

/* Register offsets from the APB base, 32-bit registers */
#define MM_REG_ID                 0x000u
#define MM_REG_CTRL               0x004u
#define MM_REG_STATUS             0x008u
#define MM_REG_IRQ_STATUS         0x00Cu
#define MM_REG_IRQ_ENABLE         0x010u
#define MM_REG_UNC_LPN            0x014u
#define MM_REG_FREE_COUNT         0x018u
#define MM_REG_CACHE_BASE_LO      0x020u
#define MM_REG_CACHE_BASE_HI      0x024u
#define MM_REG_DIR_BASE_LO        0x028u
#define MM_REG_DIR_BASE_HI        0x02Cu
#define MM_REG_BLK_BASE_LO        0x030u
#define MM_REG_BLK_BASE_HI        0x034u
#define MM_REG_SUMMARY_BASE_LO    0x038u
#define MM_REG_SUMMARY_BASE_HI    0x03Cu
#define MM_REG_GC_BASE_LO         0x040u
#define MM_REG_GC_BASE_HI         0x044u
#define MM_REG_JOURNAL_BASE_LO    0x048u
#define MM_REG_JOURNAL_BASE_HI    0x04Cu
#define MM_REG_WB_BASE_LO         0x050u
#define MM_REG_WB_BASE_HI         0x054u
#define MM_REG_WB_SLOTS           0x058u
#define MM_REG_COLD_PAGES         0x05Cu
#define MM_REG_PAD_TIMEOUT        0x060u
#define MM_REG_DIRTY_WAYS         0x064u
#define MM_REG_FREE_LOW           0x068u
#define MM_REG_FREE_CRITICAL      0x06Cu
#define MM_REG_DIE_CAP            0x070u
#define MM_REG_WEAR_THRESHOLD     0x074u
#define MM_REG_CACHE_LIMIT        0x078u
#define MM_REG_BAD_TABLE_BASE_LO  0x080u
#define MM_REG_BAD_TABLE_BASE_HI  0x084u
#define MM_REG_BAD_TABLE_COUNT    0x08Cu      /* entries */
#define MM_REG_JOURNAL_SIZE       0x090u      /* bytes */
#define MM_REG_JOURNAL_HIGH       0x094u      /* records */
#define MM_REG_CKPT_CLOSES        0x098u
#define MM_REG_SPARE_LIMIT        0x088u
#define MM_REG_REBUILD            0x09Cu
#define MM_REG_REBUILD_RESULT     0x0A0u      /* read only, valid once rebuild done is set */
#define MM_REG_REBUILD_BASE_LO    0x0A4u
#define MM_REG_REBUILD_BASE_HI    0x0A8u
#define MM_REG_STAT_SNAPSHOT      0x0F0u      /* write only, reads 0 */

/* Statistics counters, 32-bit wrapping, any write clears. JOURNAL_FILL and SPARES_LEFT are
   read-only levels. */
#define MM_REG_STAT_COMMANDS      0x100u
#define MM_REG_STAT_PAGE_OPS      0x104u
#define MM_REG_STAT_MAP_HITS      0x108u
#define MM_REG_STAT_MAP_MISSES    0x10Cu
#define MM_REG_STAT_WRITEBACKS    0x110u
#define MM_REG_STAT_PROGRAMS      0x114u
#define MM_REG_STAT_FLASH_READS   0x118u
#define MM_REG_STAT_SLOTS_HOT     0x11Cu
#define MM_REG_STAT_SLOTS_COLD    0x120u
#define MM_REG_STAT_SLOTS_GC      0x124u
#define MM_REG_STAT_SLOTS_MAP     0x128u
#define MM_REG_STAT_ERASES        0x12Cu
#define MM_REG_STAT_GC_VICTIMS    0x130u
#define MM_REG_STAT_MAP_VICTIMS   0x134u
#define MM_REG_STAT_WEAR_SWAPS    0x138u
#define MM_REG_STAT_RELOCATED     0x13Cu
#define MM_REG_STAT_LOST_SWAPS    0x140u
#define MM_REG_STAT_MAP_RESERVE_OPENS 0x144u
#define MM_REG_STAT_CHECKPOINTS   0x160u
#define MM_REG_STAT_JOURNAL_RECORDS 0x164u
#define MM_REG_JOURNAL_FILL       0x168u      /* read only, records, a write is ignored */
#define MM_REG_STAT_PROG_FAILS    0x148u
#define MM_REG_STAT_ERASE_FAILS   0x14Cu
#define MM_REG_STAT_RETIRED       0x150u
#define MM_REG_STAT_REMAPS        0x154u
#define MM_REG_STAT_MAP_LOST      0x158u
#define MM_REG_STAT_READ_COMMANDS 0x16Cu
#define MM_REG_STAT_WRITE_COMMANDS 0x170u
#define MM_REG_STAT_TRIM_COMMANDS 0x174u
#define MM_REG_STAT_FLUSH_COMMANDS 0x178u
#define MM_REG_STAT_READ_PAGES    0x17Cu
#define MM_REG_STAT_WRITE_PAGES   0x180u
#define MM_REG_STAT_TRIM_PAGES    0x184u
#define MM_REG_STAT_COALESCED     0x188u
#define MM_REG_STAT_UNC_READS     0x18Cu
#define MM_REG_STAT_MAP_UNC_FILLS 0x190u
#define MM_REG_SPARES_LEFT        0x194u      /* read only, spares */

/* Snapshot copies, read only, each at its statistic plus 0x100 */
#define MM_REG_SNAP_OFFSET        0x100u
#define MM_REG_SNAP(reg)          ((reg) + MM_REG_SNAP_OFFSET)

/* STAT_SNAPSHOT */
#define MM_STAT_SNAPSHOT_COPY     (1u << 0) /* copy every statistic to its snapshot */
#define MM_STAT_SNAPSHOT_CLEAR    (1u << 1) /* clear every counter in the same cycle */

/* ID */
#define MM_ID_VALUE               0x4D4D0001u

/* CTRL */
#define MM_CTRL_ENABLE            (1u << 0)
#define MM_CTRL_FORMAT            (1u << 1) /* write 1 to start, reads 0 */
#define MM_CTRL_KEEP              (1u << 2) /* with FORMAT: keep grown bad blocks, reads 0 */

/* STATUS */
#define MM_STATUS_INIT_DONE       (1u << 0)
#define MM_STATUS_FORMAT_BUSY     (1u << 1)
#define MM_STATUS_FORMAT_DONE     (1u << 2) /* sticky until reset */
#define MM_STATUS_READY           (1u << 3)
#define MM_STATUS_REBUILD_BUSY    (1u << 4)
#define MM_STATUS_REBUILD_DONE    (1u << 5) /* sticky until reset */

/* REBUILD */
#define MM_REBUILD_START          (1u << 0) /* write 1 to start, reads 0 */

/* REBUILD_RESULT */
#define MM_REBUILD_RESULT_ROOT    (1u << 0) /* the replay started from a complete root */
#define MM_REBUILD_RESULT_EMPTY   (1u << 1) /* no record was acknowledged */
#define MM_REBUILD_RESULT_ERROR   (1u << 2) /* inconsistent journal, nothing replayed */
#define MM_REBUILD_RESULT_IMAGE   (1u << 3) /* a slot of the root's image was unreadable */
#define MM_REBUILD_RESULT_TOKEN   (1u << 4) /* a scanned token past the map was dropped */
#define MM_REBUILD_RESULT_TABLE   (1u << 5) /* a block-table slot of the image was lost, format */
#define MM_REBUILD_RESULT_HEAD_SHIFT 12     /* sequence number of the head in 31:12 */
#define MM_REBUILD_RESULT_HEAD_MASK  0xFFFFFu

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define MM_IRQ_POOL_EMPTY         (1u << 0)
#define MM_IRQ_READ_UNC           (1u << 1)
#define MM_IRQ_MAP_UNC            (1u << 2)  /* a map-page fill came back uncorrectable */
#define MM_IRQ_PROGRAM_FAIL       (1u << 3)
#define MM_IRQ_ERASE_FAIL         (1u << 4)
#define MM_IRQ_SPARES_OUT         (1u << 5)  /* a failed plane found no spare */
#define MM_IRQ_JOURNAL_FULL       (1u << 6)
#define MM_IRQ_REBUILD_DONE       (1u << 7)
#define MM_IRQ_REBUILD_ERROR      (1u << 8)  /* REBUILD_RESULT bit 2 or 3 at the end of a rebuild */
#define MM_IRQ_RETIRED            (1u << 9)  /* a superblock was retired */
#define MM_IRQ_MAP_LOST           (1u << 10) /* GC lost a map page to an uncorrectable read */
#define MM_IRQ_DRAM_ERROR         (1u << 11) /* SLVERR or DECERR on a DRAM response */
#define MM_IRQ_ALL                0xFFFu

/* Factory bad-block table entry, one 32-bit word per block */
#define MM_BAD_BLOCK_SB_SHIFT     10
#define MM_BAD_BLOCK_DIE_SHIFT    2
#define MM_BAD_BLOCK_PLANE_SHIFT  0
#define MM_BAD_BLOCK(sb, die, plane) \
  (((unsigned)(sb) << MM_BAD_BLOCK_SB_SHIFT) | ((unsigned)(die) << MM_BAD_BLOCK_DIE_SHIFT) | \
   ((unsigned)(plane) << MM_BAD_BLOCK_PLANE_SHIFT))
#define MM_BAD_BLOCK_MASK         0x3FFFFFu
#define MM_BAD_BLOCK_BYTES        4u
#define MM_BAD_TABLE_COUNT_MASK   0xFFFFFFu

/* Field widths */
#define MM_BASE_HI_MASK           0xFFu       /* address bits 39:32 */
#define MM_WB_SLOTS_MASK          0x7FFFFFFFu
#define MM_COLD_PAGES_MASK        0xFFFFu
#define MM_PAD_TIMEOUT_MASK       0xFFFFu
#define MM_DIRTY_WAYS_MASK        0x1Fu
#define MM_FREE_LOW_MASK          0x1FFFu
#define MM_FREE_CRITICAL_MASK     0x1FFFu
#define MM_DIE_CAP_MASK           0xFu
#define MM_WEAR_THRESHOLD_MASK    0xFFFFu
#define MM_CACHE_LIMIT_MASK       0x1F1Fu     /* ways in 4:0, set-index bits in 12:8 */
#define MM_UNC_LPN_MASK           0x7FFFFFFFu
#define MM_FREE_COUNT_MASK        0x1FFFu
#define MM_JOURNAL_SIZE_MASK      0xFFFFE0u    /* reads back the size in use */
#define MM_JOURNAL_HIGH_MASK      0xFFFFFu     /* reads back the value in use */
#define MM_CKPT_CLOSES_MASK       0xFFFFu      /* 0 is stored as 1 */
#define MM_JOURNAL_FILL_MASK      0xFFFFFu
#define MM_SPARES_LEFT_MASK       0x1FFFu
#define MM_SPARE_LIMIT_MASK       0x1FFFu

/* Reset values */
#define MM_COLD_PAGES_RESET       32u
#define MM_PAD_TIMEOUT_RESET      4096u
#define MM_DIRTY_WAYS_RESET       8u
#define MM_FREE_LOW_RESET         8u
#define MM_FREE_CRITICAL_RESET    6u
#define MM_DIE_CAP_RESET          2u
#define MM_WEAR_THRESHOLD_RESET   64u
#define MM_CACHE_LIMIT_RESET      0x1F10u
#define MM_JOURNAL_SIZE_RESET     0x200000u
#define MM_JOURNAL_HIGH_RESET     65024u
#define MM_CKPT_CLOSES_RESET      16u
#define MM_JOURNAL_RESERVE_EXTRA  256u        /* reserve = map-cache ways in use + this */
#define MM_JOURNAL_ROOM_EXTRA     256u        /* journal in use >= reserve + this, in records */
#define MM_SPARE_LIMIT_RESET      0x1FFFu

#endif
