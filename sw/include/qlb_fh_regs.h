#ifndef QLB_FH_REGS_H
#define QLB_FH_REGS_H

/* IDENTIFICATION */
#define QLB_FH_REG_ID                0x000u /* RO */
#define QLB_FH_ID_VALUE              0x514C4648u /* "QLFH" */

#define QLB_FH_REG_VERSION           0x004u /* RO, release of the block */
#define QLB_FH_VERSION_PATCH_SHIFT   0
#define QLB_FH_VERSION_PATCH_MASK    0x000000FFu
#define QLB_FH_VERSION_MINOR_SHIFT   8
#define QLB_FH_VERSION_MINOR_MASK    0x0000FF00u
#define QLB_FH_VERSION_MAJOR_SHIFT   16
#define QLB_FH_VERSION_MAJOR_MASK    0xFFFF0000u
#define QLB_FH_VERSION_VALUE         0x00010000u /* 1.0.0 */

/* CONTROL AND STATUS */
#define QLB_FH_REG_CTRL              0x008u /* RW, RESYNC and COUNTER_CLEAR are pulses, read 0 */
#define QLB_FH_CTRL_ENABLE_SHIFT     0
#define QLB_FH_CTRL_ENABLE_MASK      0x00000001u
#define QLB_FH_CTRL_RECOVER_SHIFT    1
#define QLB_FH_CTRL_RECOVER_MASK     0x00000002u
#define QLB_FH_CTRL_RESYNC_SHIFT     2
#define QLB_FH_CTRL_RESYNC_MASK      0x00000004u
#define QLB_FH_CTRL_COUNTER_CLEAR_SHIFT 3
#define QLB_FH_CTRL_COUNTER_CLEAR_MASK  0x00000008u
#define QLB_FH_CTRL_RESET            0x00000002u

#define QLB_FH_REG_STATUS            0x00Cu /* RO */
#define QLB_FH_STATUS_BASED_SHIFT    0
#define QLB_FH_STATUS_BASED_MASK     0x00000001u
#define QLB_FH_STATUS_GAP_OPEN_SHIFT 1
#define QLB_FH_STATUS_GAP_OPEN_MASK  0x00000002u
#define QLB_FH_STATUS_GAP_CONFIRMED_SHIFT 2
#define QLB_FH_STATUS_GAP_CONFIRMED_MASK  0x00000004u
#define QLB_FH_STATUS_RESET          0x00000000u

/* SESSION AND FEED */
/* A 64-bit register is written low word first, and takes effect with the high word */
#define QLB_FH_REG_SESSION_LO        0x010u /* RW, session [31:0] */
#define QLB_FH_REG_SESSION_HI        0x014u /* RW, session [63:32], a write resyncs */
#define QLB_FH_SESSION_LO_RESET      0x00000000u
#define QLB_FH_SESSION_HI_RESET      0x00000000u

#define QLB_FH_REG_FEED              0x018u /* RW */
#define QLB_FH_FEED_FEED_SHIFT       0      /* sent as TID */
#define QLB_FH_FEED_FEED_MASK        0x00000003u
#define QLB_FH_FEED_RESET            0x00000000u

/* SEQUENCES */
/* A read of a low word holds the high word for the next read of the high word */
#define QLB_FH_REG_EVENT_BASE_LO     0x020u /* RW, first event sequence [31:0] */
#define QLB_FH_REG_EVENT_BASE_HI     0x024u /* RW, first event sequence [63:32] */
#define QLB_FH_EVENT_BASE_LO_RESET   0x00000001u
#define QLB_FH_EVENT_BASE_HI_RESET   0x00000000u

#define QLB_FH_REG_NEXT_SEQ_LO       0x028u /* RO, N [31:0], defined while STATUS.BASED is set */
#define QLB_FH_REG_NEXT_SEQ_HI       0x02Cu /* RO, N [63:32] */
#define QLB_FH_NEXT_SEQ_LO_RESET     0x00000000u
#define QLB_FH_NEXT_SEQ_HI_RESET     0x00000000u

#define QLB_FH_REG_EVENT_SEQ_LO      0x030u /* RO, next event sequence [31:0] */
#define QLB_FH_REG_EVENT_SEQ_HI      0x034u /* RO, next event sequence [63:32] */
#define QLB_FH_EVENT_SEQ_LO_RESET    0x00000001u
#define QLB_FH_EVENT_SEQ_HI_RESET    0x00000000u

/* RECOVERY */
#define QLB_FH_REG_ARB_WAIT          0x038u /* RW, cycles before a gap on one line is confirmed */
#define QLB_FH_ARB_WAIT_CYCLES_SHIFT 0
#define QLB_FH_ARB_WAIT_CYCLES_MASK  0x00FFFFFFu
#define QLB_FH_ARB_WAIT_RESET        0x00001000u

#define QLB_FH_REG_REQ_TIMEOUT       0x03Cu /* RW, cycles without progress before a retry */
#define QLB_FH_REQ_TIMEOUT_CYCLES_SHIFT 0
#define QLB_FH_REQ_TIMEOUT_CYCLES_MASK  0x00FFFFFFu
#define QLB_FH_REQ_TIMEOUT_RESET     0x00010000u

#define QLB_FH_REG_REQ_RETRIES       0x040u /* RW */
#define QLB_FH_REQ_RETRIES_RETRIES_SHIFT 0
#define QLB_FH_REQ_RETRIES_RETRIES_MASK  0x000000FFu
#define QLB_FH_REQ_RETRIES_RESET     0x00000003u

#define QLB_FH_REG_REQ_MAX           0x044u /* RW, a write of 0 stores 1 */
#define QLB_FH_REQ_MAX_MSGS_SHIFT    0      /* messages a request */
#define QLB_FH_REQ_MAX_MSGS_MASK     0x0000FFFFu
#define QLB_FH_REQ_MAX_RESET         0x00000100u

#define QLB_FH_REG_HIGH_WATER        0x048u /* RW, words held behind a gap on A or B */
#define QLB_FH_HIGH_WATER_WORDS_SHIFT 0
#define QLB_FH_HIGH_WATER_WORDS_MASK  0x0000FFFFu
#define QLB_FH_HIGH_WATER_RESET      0x00001800u /* full build, 0x00000180 reduced */

/* LAST LOST GAP */
#define QLB_FH_REG_LOST_FIRST_LO     0x050u /* RO, first sequence [31:0] */
#define QLB_FH_REG_LOST_FIRST_HI     0x054u /* RO, first sequence [63:32] */
#define QLB_FH_LOST_FIRST_LO_RESET   0x00000000u
#define QLB_FH_LOST_FIRST_HI_RESET   0x00000000u
#define QLB_FH_REG_LOST_COUNT        0x058u /* RO, messages, saturating */
#define QLB_FH_LOST_COUNT_RESET      0x00000000u

/* INTERRUPTS */
#define QLB_FH_REG_IRQ_STATUS        0x060u /* RW1C */
#define QLB_FH_REG_IRQ_ENABLE        0x064u /* RW, same bits */
#define QLB_FH_IRQ_LOST_SHIFT        0  /* a gap is declared lost, a resync's lost range included */
#define QLB_FH_IRQ_LOST_MASK         0x00000001u
#define QLB_FH_IRQ_DROP_SHIFT        1  /* FRAME, RUNT, OVERSIZE, SESSION or MALFORMED drop */
#define QLB_FH_IRQ_DROP_MASK         0x00000002u
#define QLB_FH_IRQ_OVERFLOW_SHIFT    2  /* OVERFLOW drop */
#define QLB_FH_IRQ_OVERFLOW_MASK     0x00000004u
#define QLB_FH_IRQ_ALL_MASK          0x00000007u
#define QLB_FH_IRQ_STATUS_RESET      0x00000000u
#define QLB_FH_IRQ_ENABLE_RESET      0x00000000u

/* LINE COUNTERS */
/* Counter k of line l is at QLB_FH_REG_LINE_CNT(l) + 4 * k */
#define QLB_FH_REG_LINE_CNT(l)       (0x100u + 32u * (unsigned)(l)) /* RO */
#define QLB_FH_LINE_A                0u
#define QLB_FH_LINE_B                1u
#define QLB_FH_LINE_R                2u
#define QLB_FH_LINE_CNT_PACKETS      0u
#define QLB_FH_LINE_CNT_DUP          1u
#define QLB_FH_LINE_CNT_FRAME        2u
#define QLB_FH_LINE_CNT_RUNT         3u
#define QLB_FH_LINE_CNT_OVERSIZE     4u
#define QLB_FH_LINE_CNT_SESSION      5u
#define QLB_FH_LINE_CNT_MALFORMED    6u
#define QLB_FH_LINE_CNT_OVERFLOW     7u
#define QLB_FH_LINE_CNT_RESET        0x00000000u

/* BLOCK COUNTERS */
#define QLB_FH_REG_EVENTS            0x180u /* RO, events sent */
#define QLB_FH_REG_SKIPPED           0x184u /* RO, system, trade and status messages */
#define QLB_FH_REG_UNKNOWN           0x188u /* RO, unknown and short messages */
#define QLB_FH_REG_REQUESTS          0x18Cu /* RO, requests sent, retries included */
#define QLB_FH_REG_RETRIES           0x190u /* RO, requests sent by a timeout */
#define QLB_FH_REG_RECOVERED         0x194u /* RO, confirmed gaps closed by N reaching G */
#define QLB_FH_REG_GAPS_LOST         0x198u /* RO, gaps declared lost, resyncs included */
#define QLB_FH_REG_MSGS_LOST         0x19Cu /* RO, messages declared lost, saturating */
#define QLB_FH_REG_RESYNCS           0x1A0u /* RO */
#define QLB_FH_EVENTS_RESET          0x00000000u
#define QLB_FH_SKIPPED_RESET         0x00000000u
#define QLB_FH_UNKNOWN_RESET         0x00000000u
#define QLB_FH_REQUESTS_RESET        0x00000000u
#define QLB_FH_RETRIES_RESET         0x00000000u
#define QLB_FH_RECOVERED_RESET       0x00000000u
#define QLB_FH_GAPS_LOST_RESET       0x00000000u
#define QLB_FH_MSGS_LOST_RESET       0x00000000u
#define QLB_FH_RESYNCS_RESET         0x00000000u
#define QLB_FH_COUNTER_MAX           0xFFFFFFFFu /* counters saturate here */

/* AXI4-LITE RESPONSES */
#define QLB_FH_RESP_OKAY             0u

#endif /* QLB_FH_REGS_H */
