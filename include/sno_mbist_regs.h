/* ==========================================================================
 * sno_mbist_regs.h : register map of the MBIST subsystem
 * ========================================================================== */

#ifndef SNO_MBIST_REGS_H
#define SNO_MBIST_REGS_H

#include <stdint.h>

/* ==========================================================================
 * Pages
 * ========================================================================== */

#define SNO_PAGE_SIZE                0x1000u
#define SNO_HUB_BASE                 0x0000u
#define SNO_CTRL_BASE(n)             (SNO_PAGE_SIZE * ((uint32_t)(n) + 1u))

/* ==========================================================================
 * Hub page
 * ========================================================================== */

#define SNO_HUB_ID                   0x000u
#define SNO_HUB_CONFIG               0x004u
#define SNO_HUB_LOCK_STATUS          0x010u
#define SNO_HUB_LOCK_CTRL            0x014u
#define SNO_HUB_LOCK_EVENT           0x018u
#define SNO_HUB_RUN_START            0x020u
#define SNO_HUB_RUN_ABORT            0x024u
#define SNO_HUB_RUN_STATUS           0x028u
#define SNO_HUB_BUDGET               0x030u
#define SNO_HUB_QUIESCE_TIMEOUT      0x034u
#define SNO_HUB_WATCHDOG             0x038u
#define SNO_HUB_WEIGHT_SUM           0x03Cu
#define SNO_HUB_INT_STATUS           0x040u
#define SNO_HUB_INT_ENABLE           0x044u
#define SNO_HUB_NET_RETRY            0x050u
#define SNO_HUB_NET_LINK             0x054u
#define SNO_HUB_NET_DROP             0x058u
#define SNO_HUB_FUSE_CTRL            0x060u
#define SNO_HUB_FUSE_STATUS          0x064u
#define SNO_HUB_FUSE_WARN            0x068u
#define SNO_HUB_FUSE_CHAIN           0x06Cu
#define SNO_HUB_REPAIR_HELD(j)       (0x070u + 4u * (uint32_t)(j))
#define SNO_HUB_PERIOD_MASK          0x080u
#define SNO_HUB_PERIOD               0x084u
#define SNO_HUB_PERIOD_STARTED       0x088u
#define SNO_HUB_PERIOD_SKIPPED       0x08Cu
#define SNO_HUB_REPAIR(i, word)      (0x400u + 16u * (uint32_t)(i) + 4u * (uint32_t)(word))

#define SNO_HUB_ID_VALUE             0x534E4F01u

/* CONFIG fields */
#define SNO_CONFIG_NUM_CTRL(v)       ((v) & 0xFu)
#define SNO_CONFIG_COLLARS(v)        (((v) >> 4) & 0x1Fu)
#define SNO_CONFIG_SPARE_ROWS(v)     (((v) >> 9) & 0x7u)
#define SNO_CONFIG_SPARE_COLS(v)     (((v) >> 12) & 0x3u)
#define SNO_CONFIG_RING_STAGES(v)    (((v) >> 14) & 0x3u)

/* LOCK_CTRL and LOCK_STATUS */
#define SNO_LOCK_ACQUIRE(mask)       ((uint32_t)(mask) & 0xFFu)
#define SNO_LOCK_RELEASE(mask)       (((uint32_t)(mask) & 0xFFu) << 8)
#define SNO_LOCK_FORCE               (1u << 31)
#define SNO_LOCK_OWNER(v, n)         (((v) >> (2u * (n))) & 0x3u)
#define SNO_OWNER_FREE               0u
#define SNO_OWNER_JTAG               1u
#define SNO_OWNER_APB                2u

/* RUN_START fields */
#define SNO_RUN_MASK(mask)           ((uint32_t)(mask) & 0xFFu)
#define SNO_RUN_INFIELD              (1u << 8)

/* RUN_STATUS fields */
#define SNO_RUN_RUNNING(v)           ((v) & 0xFFu)
#define SNO_RUN_DONE(v)              (((v) >> 8) & 0xFFu)
#define SNO_RUN_ERROR(v)             (((v) >> 16) & 0xFFu)

/* FUSE_CTRL commands, one per write */
#define SNO_FUSE_PROGRAM             (1u << 0)
#define SNO_FUSE_READBACK            (1u << 1)
#define SNO_FUSE_RELOAD              (1u << 2)

/* FUSE_STATUS fields */
#define SNO_FUSE_ERROR(v)            ((v) & 0xFu)
#define SNO_FUSE_BUSY(v)             (((v) >> 4) & 1u)
#define SNO_FUSE_LOADED(v)           (((v) >> 5) & 1u)

/* FUSE_CHAIN fields */
#define SNO_CHAIN_FIRST(v)           ((v) & 0x7Fu)
#define SNO_CHAIN_MISMATCH(v)        (((v) >> 8) & 1u)
#define SNO_CHAIN_BROKEN(v)          (((v) >> 9) & 1u)

/* PERIOD_MASK and PERIOD, in units of 1,024 clk cycles */
#define SNO_PERIOD_MASK(mask)        ((uint32_t)(mask) & 0xFFu)
#define SNO_PERIOD_UNITS(v)          ((uint32_t)(v) & 0xFFFFFFu)
#define SNO_PERIOD_UNIT              1024u
#define SNO_PERIOD_OFF               0u

/* REPAIR_HELD: word and bit of collar i */
#define SNO_HELD_WORD(i)             ((uint32_t)(i) / 32u)
#define SNO_HELD_BIT(i)              (1u << ((uint32_t)(i) % 32u))

/* INT_STATUS and INT_ENABLE bits */
#define SNO_INT_LINK                 (1u << 0)
#define SNO_INT_LOCK_FORCED          (1u << 1)
#define SNO_INT_WATCHDOG             (1u << 2)
#define SNO_INT_FUSE                 (1u << 3)
#define SNO_INT_RUN_DONE             (1u << 4)
#define SNO_INT_RUN_ERROR            (1u << 5)
#define SNO_INT_CHAIN                (1u << 6)
#define SNO_INT_TRANSP_FAIL          (1u << 7)
#define SNO_INT_PERIOD_SKIP          (1u << 8)
#define SNO_INT_ERRORS               (SNO_INT_LINK | SNO_INT_WATCHDOG | SNO_INT_FUSE | \
                                      SNO_INT_RUN_ERROR | SNO_INT_CHAIN | SNO_INT_TRANSP_FAIL)

/* ==========================================================================
 * Controller window
 * ========================================================================== */

#define SNO_CTRL_STATUS              0x000u
#define SNO_CTRL_MASK                0x004u
#define SNO_CTRL_SESSION             0x008u
#define SNO_CTRL_PAIR_COUNT          0x00Cu
#define SNO_CTRL_PROG_LEN            0x010u
#define SNO_CTRL_PROG_COMMIT         0x014u
#define SNO_CTRL_DIAG_STOP           0x020u
#define SNO_CTRL_DIAG_CTRL           0x024u
#define SNO_CTRL_RESTART_ELEM        0x028u
#define SNO_CTRL_RESTART_ADDR        0x02Cu
#define SNO_CTRL_FIFO_COUNT          0x040u
#define SNO_CTRL_FIFO_POP            0x044u
#define SNO_CTRL_FIFO_HIGH           0x048u
#define SNO_CTRL_FAIL_COUNT          0x04Cu
#define SNO_CTRL_OVERFLOW_COUNT      0x050u
#define SNO_CTRL_POP_COUNT           0x054u
#define SNO_CTRL_RESUME_POINT        0x058u
#define SNO_CTRL_RESUME_ADDR         0x05Cu
#define SNO_CTRL_NODE_DROP           0x060u
#define SNO_CTRL_NODE_STALE          0x064u
#define SNO_CTRL_NODE_REPLAY         0x068u
#define SNO_CTRL_SIG_INFO            0x06Cu
#define SNO_CTRL_SIG_PRED(w)         (0x070u + 4u * (uint32_t)(w))
#define SNO_CTRL_SIG_SEEN(w)         (0x090u + 4u * (uint32_t)(w))
#define SNO_CTRL_SIG_LAST_INFO       0x0ACu
#define SNO_CTRL_SIG_LAST(w)         (0x0B0u + 4u * (uint32_t)(w))
#define SNO_CTRL_PAIR(p)             (0x100u + 4u * (uint32_t)(p))
#define SNO_CTRL_PROG(e)             (0x180u + 4u * (uint32_t)(e))
#define SNO_CTRL_RESULT(k)           (0x200u + 4u * (uint32_t)(k))
#define SNO_CTRL_ALLOC(k, word)      (0x300u + 16u * (uint32_t)(k) + 4u * (uint32_t)(word))
#define SNO_CTRL_SIG_EXPECT(k, word) (0x400u + 32u * (uint32_t)(k) + 4u * (uint32_t)(word))

/* STATUS fields */
#define SNO_STATUS_STATE(v)          ((v) & 0x3u)
#define SNO_STATE_IDLE               0u
#define SNO_STATE_RUNNING            1u
#define SNO_STATE_STOPPED            2u
#define SNO_STATE_DONE               3u
#define SNO_STATUS_COLLAR(v)         (((v) >> 4) & 0xFu)
#define SNO_STATUS_ERROR(v)          (((v) >> 8) & 0xFu)
#define SNO_STATUS_PROG_STATE(v)     (((v) >> 12) & 0x3u)
#define SNO_STATUS_REJECT(v)         (((v) >> 14) & 0x7u)
#define SNO_STATUS_TRULE(v)          (((v) >> 17) & 0x7u)
#define SNO_STATUS_TFORM             (1u << 20)
#define SNO_STATUS_REFUSAL(v)        (((v) >> 21) & 0x7u)

/* First transparent rule broken, STATUS bits 19:17 */
#define SNO_TRULE_NONE               0u
#define SNO_TRULE_FIRST              1u
#define SNO_TRULE_READ_FIRST         2u
#define SNO_TRULE_INTERACT           3u
#define SNO_TRULE_RESTORE            4u
#define SNO_TRULE_READ_AFTER         5u
#define SNO_TRULE_LAST_READS         6u

/* Session refusal, STATUS bits 23:21 */
#define SNO_REFUSE_NONE              0u
#define SNO_REFUSE_ALGORITHM         1u
#define SNO_REFUSE_BACKGROUND        2u
#define SNO_REFUSE_DIAGNOSIS         3u
#define SNO_REFUSE_SIGNATURE         4u

/* SESSION bits */
#define SNO_SESSION_SCRAMBLE         (1u << 0)
#define SNO_SESSION_TRANSPARENT      (1u << 1)

/* SIG_INFO fields, and words of SIG_PRED and SIG_SEEN */
#define SNO_SIG_VALID                (1u << 0)
#define SNO_SIG_COLLAR(v)            (((v) >> 4) & 0xFu)
#define SNO_SIG_PAIR(v)              (((v) >> 8) & 0xFu)
#define SNO_SIG_BG(v)                (((v) >> 12) & 0x7u)
#define SNO_SIG_MISR_WIDTH(v)        (((v) >> 16) & 0xFFu)
#define SNO_SIG_WORDS                5u

/* SIG_LAST_INFO fields, and words of SIG_LAST */
#define SNO_SIG_LAST_VALID           (1u << 0)
#define SNO_SIG_LAST_MISMATCH        (1u << 1)
#define SNO_SIG_LAST_COLLAR(v)       (((v) >> 4) & 0xFu)
#define SNO_SIG_LAST_PAIR(v)         (((v) >> 8) & 0xFu)

/* SIG_EXPECT entry: words 0 to SNO_SIG_WORDS-1 hold the signature, then valid */
#define SNO_SIG_EXPECT_VALID_WORD    5u
#define SNO_SIG_EXPECT_VALID         (1u << 0)

/* Pair entry */
#define SNO_PAIR(alg, bg, k, col_fast, main_b)                                    \
  (((uint32_t)(alg) & 0x7u) | (((uint32_t)(bg) & 0x7u) << 4) |                    \
   (((uint32_t)(k) & 0xFu) << 8) | (((uint32_t)(col_fast) & 1u) << 12) |           \
   (((uint32_t)(main_b) & 1u) << 13))
#define SNO_ALG_USER                 0u
#define SNO_ALG_MATS_PLUS            1u
#define SNO_ALG_MARCH_CM             2u
#define SNO_ALG_MARCH_SS             3u
#define SNO_ALG_BWE                  4u
#define SNO_ALG_SIGNATURE            5u
#define SNO_BG_SOLID                 0u
#define SNO_BG_CHECKER               1u
#define SNO_BG_INV_CHECKER           2u
#define SNO_BG_ROW_STRIPE            3u
#define SNO_BG_COL_STRIPE            4u
#define SNO_BG_INTRA                 5u

/* Element words */
#define SNO_OP_R0                    0u
#define SNO_OP_R1                    1u
#define SNO_OP_W0                    2u
#define SNO_OP_W1                    3u
#define SNO_DIR_UP                   0u
#define SNO_DIR_DOWN                 1u
#define SNO_DIR_EITHER               2u
#define SNO_MARCH(dir, interact, repeat, count, ops)                              \
  ((1u << 30) | (((uint32_t)(dir) & 0x3u) << 28) |                                \
   (((uint32_t)(interact) & 1u) << 27) | ((((uint32_t)(repeat) - 1u) & 0xFu) << 23) | \
   ((((uint32_t)(count) - 1u) & 0x7u) << 20) | ((uint32_t)(ops) & 0xFFFFu))
#define SNO_PAUSE(cycles)            ((2u << 30) | (((uint32_t)(cycles) - 1u) & 0xFFFFFFu))

/* RESULT fields */
#define SNO_RESULT_VERDICT(v)        ((v) & 0x7u)
#define SNO_VERDICT_NONE             0u
#define SNO_VERDICT_PASS             1u
#define SNO_VERDICT_FAIL             2u
#define SNO_VERDICT_ABORTED          3u
#define SNO_VERDICT_DENIED           4u
#define SNO_RESULT_BIRA(v)           (((v) >> 3) & 0x3u)
#define SNO_RESULT_ERROR(v)          (((v) >> 5) & 0xFu)
#define SNO_RESULT_PAIR_NA           (1u << 9)
#define SNO_RESULT_INTERACT_NA       (1u << 10)
#define SNO_RESULT_DIAGNOSTIC        (1u << 11)
#define SNO_RESULT_HELD              (1u << 12)
#define SNO_RESULT_TRANSPARENT       (1u << 13)
#define SNO_RESULT_READBACK          (1u << 14)

/* Fail record words */
#define SNO_FAIL_ROW(w0)             ((w0) & 0xFFFu)
#define SNO_FAIL_COL(w0)             (((w0) >> 12) & 0xFu)
#define SNO_FAIL_FIRST_BIT(w0)       (((w0) >> 16) & 0xFFu)
#define SNO_FAIL_LAST_BIT(w0)        (((w0) >> 24) & 0xFFu)
#define SNO_FAIL_BIT_COUNT(w1)       ((w1) & 0xFFu)
#define SNO_FAIL_COLLAR(w1)          (((w1) >> 8) & 0xFu)
#define SNO_FAIL_ELEMENT(w1)         (((w1) >> 12) & 0xFu)
#define SNO_FAIL_OP(w1)              (((w1) >> 16) & 0x7u)
#define SNO_FAIL_PAIR(w1)            (((w1) >> 19) & 0xFu)
#define SNO_FAIL_BG(w1)              (((w1) >> 23) & 0x7u)
#define SNO_FAIL_PORT_B              (1u << 26)
#define SNO_FAIL_INTERMITTENT        (1u << 27)
#define SNO_FAIL_SIGNATURE           (1u << 28)
#define SNO_FAIL_CAM                 (1u << 29)
#define SNO_FAIL_VALID               (1u << 31)

/* ==========================================================================
 * Status and error codes
 * ========================================================================== */

#define SNO_ST_OK                    0u
#define SNO_ST_PENDING               1u
#define SNO_ST_NOT_READY             2u
#define SNO_ST_DECODE                3u
#define SNO_ST_LOCK                  4u
#define SNO_ST_BUSY                  5u
#define SNO_ST_ILLEGAL               6u
#define SNO_ST_LINK                  7u
#define SNO_ST_IDLE                  8u

#define SNO_ERR_NONE                 0u
#define SNO_ERR_ILLEGAL_PROGRAM      1u
#define SNO_ERR_BUDGET               2u
#define SNO_ERR_QUIESCE_TIMEOUT      3u
#define SNO_ERR_WATCHDOG             4u
#define SNO_ERR_ABORTED              5u
#define SNO_ERR_LINK                 6u
#define SNO_ERR_FUSE                 7u
#define SNO_ERR_PROGRAM_VERIFY       8u
#define SNO_ERR_OTP_FULL             9u
#define SNO_ERR_CHAIN                10u
#define SNO_ERR_NOT_APPLICABLE       11u
#define SNO_ERR_NOT_TRANSPARENT      12u

#endif
