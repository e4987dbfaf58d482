#ifndef QLB_REGS_H
#define QLB_REGS_H

/* IDENTIFICATION AND SIZES */
#define QLB_REG_ID                0x000u /* RO */
#define QLB_ID_VALUE              0x514C4231u /* "QLB1" */

#define QLB_REG_VERSION           0x03Cu /* RO, release of the block */
#define QLB_VERSION_PATCH_SHIFT   0
#define QLB_VERSION_PATCH_MASK    0x000000FFu
#define QLB_VERSION_MINOR_SHIFT   8
#define QLB_VERSION_MINOR_MASK    0x0000FF00u
#define QLB_VERSION_MAJOR_SHIFT   16
#define QLB_VERSION_MAJOR_MASK    0xFFFF0000u
#define QLB_VERSION_VALUE         0x00010000u /* 1.0.0 */

#define QLB_REG_SIZE0             0x004u /* RO */
#define QLB_SIZE0_BOOKS_SHIFT     0
#define QLB_SIZE0_BOOKS_MASK      0x000000FFu
#define QLB_SIZE0_FEEDS_SHIFT     8
#define QLB_SIZE0_FEEDS_MASK      0x0000FF00u
#define QLB_SIZE0_LANES_SHIFT     16
#define QLB_SIZE0_LANES_MASK      0x00FF0000u
#define QLB_SIZE0_VALUE           0x00020410u /* full build */

#define QLB_REG_SIZE1             0x008u /* RO */
#define QLB_SIZE1_STRIKES_SHIFT   0
#define QLB_SIZE1_STRIKES_MASK    0x0000FFFFu
#define QLB_SIZE1_TICKS_SHIFT     16
#define QLB_SIZE1_TICKS_MASK      0xFFFF0000u
#define QLB_SIZE1_VALUE           0x10001000u /* full build */

/* CONTROL AND STATUS */
#define QLB_REG_CTRL              0x00Cu /* WO, bits are pulses, reads 0 */
#define QLB_CTRL_RESYNC_SHIFT     0      /* one bit per feed */
#define QLB_CTRL_RESYNC_MASK      0x0000000Fu
#define QLB_CTRL_RESYNC(f)        (1u << (QLB_CTRL_RESYNC_SHIFT + (f)))
#define QLB_CTRL_COUNTER_CLEAR_SHIFT 8
#define QLB_CTRL_COUNTER_CLEAR    0x00000100u

#define QLB_REG_STATUS            0x010u /* RO */
#define QLB_STATUS_INIT_DONE_SHIFT   0
#define QLB_STATUS_INIT_DONE         0x00000001u
#define QLB_STATUS_BCMD_EMPTY_SHIFT  4   /* book-command FIFO empty, per feed */
#define QLB_STATUS_BCMD_EMPTY_MASK   0x000000F0u
#define QLB_STATUS_SCMD_EMPTY_SHIFT  8   /* sched-command FIFO empty, per feed */
#define QLB_STATUS_SCMD_EMPTY_MASK   0x00000F00u
#define QLB_STATUS_RESET             0x00000FF0u /* INIT_DONE rises after the reset sweep */

/* INTERRUPTS */
#define QLB_REG_IRQ_STATUS        0x014u /* RW1C */
#define QLB_REG_IRQ_ENABLE        0x018u /* RW, same bits */
#define QLB_IRQ_STALE_SHIFT       0  /* a book's stale flag is set */
#define QLB_IRQ_GAP_SHIFT         1  /* a sequence gap is counted */
#define QLB_IRQ_OLD_SHIFT         2  /* an old or duplicate sequence is counted */
#define QLB_IRQ_UNSUB_SHIFT       3  /* an unbound instrument is counted */
#define QLB_IRQ_ORDER_SHIFT       4  /* UNKNOWN, DUP_ADD, FULL, QTY or BAD_TYPE */
#define QLB_IRQ_CMD_REJECT_SHIFT  5  /* a book or sched command refused when applied */
#define QLB_IRQ_BCMD_DONE_SHIFT   6  /* a book command applied or refused */
#define QLB_IRQ_SCMD_DONE_SHIFT   7  /* a sched command applied or refused */
#define QLB_IRQ_SLIDE_DONE_SHIFT  8  /* a slide's completion record is sent */
#define QLB_IRQ_STALE             (1u << QLB_IRQ_STALE_SHIFT)
#define QLB_IRQ_GAP               (1u << QLB_IRQ_GAP_SHIFT)
#define QLB_IRQ_OLD               (1u << QLB_IRQ_OLD_SHIFT)
#define QLB_IRQ_UNSUB             (1u << QLB_IRQ_UNSUB_SHIFT)
#define QLB_IRQ_ORDER             (1u << QLB_IRQ_ORDER_SHIFT)
#define QLB_IRQ_CMD_REJECT        (1u << QLB_IRQ_CMD_REJECT_SHIFT)
#define QLB_IRQ_BCMD_DONE         (1u << QLB_IRQ_BCMD_DONE_SHIFT)
#define QLB_IRQ_SCMD_DONE         (1u << QLB_IRQ_SCMD_DONE_SHIFT)
#define QLB_IRQ_SLIDE_DONE        (1u << QLB_IRQ_SLIDE_DONE_SHIFT)
#define QLB_IRQ_ALL_MASK          0x000001FFu
#define QLB_IRQ_STATUS_RESET      0x00000000u
#define QLB_IRQ_ENABLE_RESET      0x00000000u

/* BOOK STATUS */
#define QLB_REG_STALE             0x01Cu /* RO, [15:0] stale flag per book */
#define QLB_STALE_MASK            0x0000FFFFu
#define QLB_STALE_RESET           0x00000000u
#define QLB_REG_BOUND             0x020u /* RO, [15:0] book bound to an instrument */
#define QLB_BOUND_MASK            0x0000FFFFu
#define QLB_BOUND_RESET           0x00000000u

/* Last command applied or refused */
#define QLB_REG_BCMD_DONE         0x024u /* RO */
#define QLB_REG_SCMD_DONE         0x028u /* RO */
#define QLB_BCMD_DONE_RESET       0x00000000u
#define QLB_SCMD_DONE_RESET       0x00000000u
#define QLB_DONE_TAG_SHIFT        0
#define QLB_DONE_TAG_MASK         0x000000FFu
#define QLB_DONE_STATUS_SHIFT     8
#define QLB_DONE_STATUS_MASK      0x00000F00u
#define QLB_DONE_VALID_SHIFT      31 /* one reported since reset */
#define QLB_DONE_VALID            0x80000000u

/* WINDOW SLIDES */
#define QLB_REG_SLIDE_STATUS      0x02Cu /* RO */
#define QLB_SLIDE_STATUS_PENDING_SHIFT 0  /* slide in progress, per book */
#define QLB_SLIDE_STATUS_PENDING_MASK  0x0000FFFFu
#define QLB_SLIDE_STATUS_WALKING_SHIFT 16 /* walk active */
#define QLB_SLIDE_STATUS_WALKING       0x00010000u
#define QLB_SLIDE_STATUS_BOOK_SHIFT    20 /* book of the walk, or of the last one */
#define QLB_SLIDE_STATUS_BOOK_MASK     0x00F00000u
#define QLB_SLIDE_STATUS_RESET         0x00000000u

#define QLB_REG_GUARD             0x030u /* RW */
#define QLB_GUARD_SLOTS_SHIFT     0      /* slots without a free ladder cycle, 0 means 256 */
#define QLB_GUARD_SLOTS_MASK      0x000000FFu
#define QLB_GUARD_RESET           16u

#define QLB_REG_SLIDE_CNT         0x034u /* RO, slides completed */
#define QLB_SLIDE_CNT_RESET       0x00000000u
#define QLB_REG_GUARD_CNT         0x038u /* RO, slots left empty by the guard */
#define QLB_GUARD_CNT_RESET       0x00000000u

/* BOOK COMMANDS */
#define QLB_REG_BCMD_SEQ_LO       0x040u /* RW, sequence [31:0] */
#define QLB_REG_BCMD_SEQ_HI       0x044u /* RW, sequence [63:32] */
#define QLB_REG_BCMD_INSTR        0x048u /* RW, instrument */
#define QLB_REG_BCMD_BASE         0x04Cu /* RW, window base */
#define QLB_REG_BCMD_SHIFT        0x050u /* RW, [12:0] signed shift in ticks */
#define QLB_BCMD_SHIFT_SHIFT      0
#define QLB_BCMD_SHIFT_MASK       0x00001FFFu
#define QLB_BCMD_SEQ_LO_RESET     0x00000000u
#define QLB_BCMD_SEQ_HI_RESET     0x00000000u
#define QLB_BCMD_INSTR_RESET      0x00000000u
#define QLB_BCMD_BASE_RESET       0x00000000u
#define QLB_BCMD_SHIFT_RESET      0x00000000u

#define QLB_REG_BCMD_PUSH         0x054u /* WO, SLVERR when refused */
#define QLB_BCMD_PUSH_KIND_SHIFT  0
#define QLB_BCMD_PUSH_KIND_MASK   0x00000003u
#define QLB_BCMD_PUSH_IMM_SHIFT   2
#define QLB_BCMD_PUSH_IMM         0x00000004u
#define QLB_BCMD_PUSH_FEED_SHIFT  4
#define QLB_BCMD_PUSH_FEED_MASK   0x00000030u
#define QLB_BCMD_PUSH_BOOK_SHIFT  8
#define QLB_BCMD_PUSH_BOOK_MASK   0x00000F00u
#define QLB_BCMD_PUSH_TAG_SHIFT   16
#define QLB_BCMD_PUSH_TAG_MASK    0x00FF0000u

/* Book command kinds */
#define QLB_BCMD_ADD_INSTR        0u
#define QLB_BCMD_REMOVE_INSTR     1u
#define QLB_BCMD_SLIDE            2u
#define QLB_BCMD_STALE_CLEAR      3u

/* SCHED COMMANDS */
#define QLB_REG_SCMD_SEQ_LO       0x060u /* RW, sequence [31:0] */
#define QLB_REG_SCMD_SEQ_HI       0x064u /* RW, sequence [63:32] */
#define QLB_REG_SCMD_TARGET       0x068u /* RW, [11:0] strike, or block for block kinds */
#define QLB_SCMD_TARGET_SHIFT     0
#define QLB_SCMD_TARGET_MASK      0x00000FFFu
#define QLB_REG_SCMD_MASK         0x06Cu /* RW, [15:0] strikes of the block */
#define QLB_SCMD_MASK_SHIFT       0
#define QLB_SCMD_MASK_MASK        0x0000FFFFu
#define QLB_SCMD_SEQ_LO_RESET     0x00000000u
#define QLB_SCMD_SEQ_HI_RESET     0x00000000u
#define QLB_SCMD_TARGET_RESET     0x00000000u
#define QLB_SCMD_MASK_RESET       0x00000000u

#define QLB_REG_SCMD_PUSH         0x070u /* WO, SLVERR when refused */
#define QLB_SCMD_PUSH_KIND_SHIFT  0
#define QLB_SCMD_PUSH_KIND_MASK   0x00000007u
#define QLB_SCMD_PUSH_IMM_SHIFT   3
#define QLB_SCMD_PUSH_IMM         0x00000008u
#define QLB_SCMD_PUSH_FEED_SHIFT  4
#define QLB_SCMD_PUSH_FEED_MASK   0x00000030u
#define QLB_SCMD_PUSH_BOOK_SHIFT  8
#define QLB_SCMD_PUSH_BOOK_MASK   0x00000F00u
#define QLB_SCMD_PUSH_TAG_SHIFT   16
#define QLB_SCMD_PUSH_TAG_MASK    0x00FF0000u

/* Sched command kinds */
#define QLB_SCMD_BANK_SWAP        0u
#define QLB_SCMD_ADD_STRIKE       1u
#define QLB_SCMD_REMOVE_STRIKE    2u
#define QLB_SCMD_ADD_BLOCK        3u
#define QLB_SCMD_REMOVE_BLOCK     4u /* kinds 5 to 7 are reserved */

/* Command status */
#define QLB_CMD_ST_OK             0u
#define QLB_CMD_ST_BOUND          1u /* book or (feed, instrument) already bound */
#define QLB_CMD_ST_UNBOUND        2u /* book not bound to the command's feed */
#define QLB_CMD_ST_SLIDE_BEST     3u /* slide would move a best out of the window */
#define QLB_CMD_ST_SLIDE_BUSY     4u /* the book already has a slide in progress */
#define QLB_CMD_ST_SLIDE_ARG      5u /* slide shift out of range */
#define QLB_CMD_ST_OWNER          6u /* strike block owned by another book */

/* STRIKE PARAMETERS */
#define QLB_REG_PRM_STRIKE        0x080u /* RW */
#define QLB_PRM_STRIKE_STRIKE_SHIFT 0
#define QLB_PRM_STRIKE_STRIKE_MASK  0x00000FFFu
#define QLB_PRM_STRIKE_BANK_SHIFT   16
#define QLB_PRM_STRIKE_BANK         0x00010000u
#define QLB_REG_PRM_LNK           0x084u /* RW, ln K, signed Q5.26 */
#define QLB_REG_PRM_INV           0x088u /* RW */
#define QLB_PRM_INV_MANT_SHIFT    0
#define QLB_PRM_INV_MANT_MASK     0x0003FFFFu
#define QLB_PRM_INV_SHIFT_SHIFT   24
#define QLB_PRM_INV_SHIFT_MASK    0x3F000000u
#define QLB_REG_PRM_C             0x08Cu /* RW, c, signed Q10.21 */
#define QLB_REG_PRM_WLO           0x090u /* RW, window lo, signed Q5.26 */
#define QLB_REG_PRM_WHI           0x094u /* RW, window hi, signed Q5.26 */
#define QLB_PRM_STRIKE_RESET      0x00000000u
#define QLB_PRM_LNK_RESET         0x00000000u
#define QLB_PRM_INV_RESET         0x00000000u
#define QLB_PRM_C_RESET           0x00000000u
#define QLB_PRM_WLO_RESET         0x00000000u
#define QLB_PRM_WHI_RESET         0x00000000u

#define QLB_REG_PRM_WRITE         0x098u /* WO, SLVERR when refused */
#define QLB_PRM_WRITE_PRM_SHIFT   0
#define QLB_PRM_WRITE_PRM         0x00000001u /* write parameters */
#define QLB_PRM_WRITE_WIN_SHIFT   1
#define QLB_PRM_WRITE_WIN         0x00000002u /* write window */

#define QLB_REG_PRM_STATE         0x09Cu /* RO, for PRM_STRIKE */
#define QLB_PRM_STATE_IN_CHAIN_SHIFT  0
#define QLB_PRM_STATE_IN_CHAIN        0x00000001u
#define QLB_PRM_STATE_OWNED_SHIFT     1
#define QLB_PRM_STATE_OWNED           0x00000002u
#define QLB_PRM_STATE_OWNER_SHIFT     4  /* OWNER and OWNER_BANK hold only while OWNED is set */
#define QLB_PRM_STATE_OWNER_MASK      0x000000F0u
#define QLB_PRM_STATE_OWNER_BANK_SHIFT 8
#define QLB_PRM_STATE_OWNER_BANK      0x00000100u
#define QLB_PRM_STATE_RESET           0x00000000u

/* PER-BOOK STATE */
#define QLB_REG_BOOK_STATE(b)     (0x100u + 4u * (unsigned)(b)) /* RO */
#define QLB_BOOK_STATE_GEN_SHIFT   0
#define QLB_BOOK_STATE_GEN_MASK    0x000000FFu
#define QLB_BOOK_STATE_BANK_SHIFT  8
#define QLB_BOOK_STATE_BANK        0x00000100u
#define QLB_BOOK_STATE_BOUND_SHIFT 9
#define QLB_BOOK_STATE_BOUND       0x00000200u
#define QLB_BOOK_STATE_STALE_SHIFT 10
#define QLB_BOOK_STATE_STALE       0x00000400u
#define QLB_BOOK_STATE_FEED_SHIFT  12
#define QLB_BOOK_STATE_FEED_MASK   0x00003000u
#define QLB_BOOK_STATE_RESET       0x00000000u

/* COUNTERS */
#define QLB_REG_FEED_CNT(f, k)    (0x200u + 16u * (unsigned)(f) + 4u * (unsigned)(k)) /* RO */
#define QLB_FEED_CNT_GAP          0u
#define QLB_FEED_CNT_OLD          1u
#define QLB_FEED_CNT_UNSUB        2u
#define QLB_FEED_CNT_BAD_TYPE     3u
#define QLB_FEED_CNT_RESET        0x00000000u

#define QLB_REG_BOOK_CNT(b, k)    (0x400u + 32u * (unsigned)(b) + 4u * (unsigned)(k)) /* RO */
#define QLB_BOOK_CNT_UNKNOWN      0u
#define QLB_BOOK_CNT_DUP_ADD      1u
#define QLB_BOOK_CNT_FULL         2u
#define QLB_BOOK_CNT_QTY          3u
#define QLB_BOOK_CNT_CMD_REJ      4u
#define QLB_BOOK_CNT_RESET        0x00000000u

/* SIZES OF THE FULL BUILD */
#define QLB_NUM_FEEDS             4u
#define QLB_MAX_BOOKS             16u

/* AXI4-LITE RESPONSES */
#define QLB_RESP_OKAY             0u
#define QLB_RESP_SLVERR           2u

#endif /* QLB_REGS_H */
