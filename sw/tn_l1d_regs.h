#ifndef TN_L1D_REGS_H
#define TN_L1D_REGS_H

#include <stdint.h>

/* Register offsets in the 4 KiB APB window */
#define TN_L1D_CTRL             0x000u
#define TN_L1D_PF_CTRL          0x004u
#define TN_L1D_ERR_INJ          0x008u
#define TN_L1D_TXN_STATUS       0x010u
#define TN_L1D_ST_STATUS        0x014u
#define TN_L1D_ERR_LOG          0x020u
#define TN_L1D_ERR_ADDR_LO      0x024u
#define TN_L1D_ERR_ADDR_HI      0x028u
#define TN_L1D_ERR_COUNT        0x02Cu
#define TN_L1D_IRQ_ENABLE       0x030u
#define TN_L1D_IRQ_STATUS       0x034u
#define TN_L1D_TXN_STATUS1      0x040u

/* CTRL */
#define TN_L1D_CTRL_SCRUB_EN            (1u << 0)
#define TN_L1D_CTRL_RS_EXT              (1u << 1)

/* PF_CTRL */
#define TN_L1D_PF_CTRL_NEXTLINE         (1u << 0)
#define TN_L1D_PF_CTRL_STRIDE           (1u << 1)
#define TN_L1D_PF_CTRL_DEGREE_SHIFT     4
#define TN_L1D_PF_CTRL_DEGREE_MASK      (0x7u << TN_L1D_PF_CTRL_DEGREE_SHIFT)
#define TN_L1D_PF_CTRL_THR_LOW_SHIFT    8
#define TN_L1D_PF_CTRL_THR_LOW_MASK     (0x1Fu << TN_L1D_PF_CTRL_THR_LOW_SHIFT)
#define TN_L1D_PF_CTRL_THR_HIGH_SHIFT   16
#define TN_L1D_PF_CTRL_THR_HIGH_MASK    (0x1Fu << TN_L1D_PF_CTRL_THR_HIGH_SHIFT)
#define TN_L1D_PF_CTRL_DISTANCE_SHIFT   24
#define TN_L1D_PF_CTRL_DISTANCE_MASK    (0x1Fu << TN_L1D_PF_CTRL_DISTANCE_SHIFT)

/* ERR_INJ */
#define TN_L1D_ERR_INJ_DATA_SHIFT       0
#define TN_L1D_ERR_INJ_DATA_MASK        (0x3u << TN_L1D_ERR_INJ_DATA_SHIFT)
#define TN_L1D_ERR_INJ_DATA_OFF         0u
#define TN_L1D_ERR_INJ_DATA_SINGLE      1u
#define TN_L1D_ERR_INJ_DATA_DOUBLE      2u
#define TN_L1D_ERR_INJ_TAG              (1u << 4)

/* TXN_STATUS and TXN_STATUS1 */
#define TN_L1D_TXN_STATUS_T(thread)     ((thread) ? TN_L1D_TXN_STATUS1 : TN_L1D_TXN_STATUS)
#define TN_L1D_TXN_STATUS_DEPTH_SHIFT   0
#define TN_L1D_TXN_STATUS_DEPTH_MASK    (0xFu << TN_L1D_TXN_STATUS_DEPTH_SHIFT)
#define TN_L1D_TXN_STATUS_ACTIVE        (1u << 8)
#define TN_L1D_TXN_STATUS_ABORTING      (1u << 9)
#define TN_L1D_TXN_STATUS_SUSPENDED     (1u << 10)
#define TN_L1D_TXN_STATUS_RS_STATE_SHIFT 12
#define TN_L1D_TXN_STATUS_RS_STATE_MASK (0x3u << TN_L1D_TXN_STATUS_RS_STATE_SHIFT)
#define TN_L1D_TXN_STATUS_CAUSE_SHIFT   16
#define TN_L1D_TXN_STATUS_CAUSE_MASK    (0xFFu << TN_L1D_TXN_STATUS_CAUSE_SHIFT)

/* TXN_STATUS.RS_STATE values */
#define TN_L1D_RS_IDLE                  0u
#define TN_L1D_RS_TRACK                 1u
#define TN_L1D_RS_CLEAR_WAIT            2u
#define TN_L1D_RS_CLEAR_SENT            3u

/* ST_STATUS */
#define TN_L1D_ST_STATUS_IDLE           (1u << 0)

/* ERR_LOG */
#define TN_L1D_ERR_LOG_VALID            (1u << 0)
#define TN_L1D_ERR_LOG_CAUSE_SHIFT      8
#define TN_L1D_ERR_LOG_CAUSE_MASK       (0x1Fu << TN_L1D_ERR_LOG_CAUSE_SHIFT)
#define TN_L1D_ERR_LOG_SOURCE_SHIFT     16
#define TN_L1D_ERR_LOG_SOURCE_MASK      (0x7u << TN_L1D_ERR_LOG_SOURCE_SHIFT)
#define TN_L1D_ERR_LOG_THREAD           (1u << 24)

/* ERR_ADDR_HI */
#define TN_L1D_ERR_ADDR_HI_MASK         0xFFFFu

/* Error sources in ERR_LOG.SOURCE */
#define TN_L1D_SRC_LSU                  0u
#define TN_L1D_SRC_TAG                  1u
#define TN_L1D_SRC_MSHR                 2u
#define TN_L1D_SRC_WB                   3u
#define TN_L1D_SRC_SNOOP                4u
#define TN_L1D_SRC_FABRIC               5u
#define TN_L1D_SRC_TXN                  6u

/* Error causes in ERR_LOG.CAUSE */
enum tn_l1d_err_cause {
    TN_L1D_ERR_NONE = 0,
    TN_L1D_ERR_FAB_BAD_ID = 1,
    TN_L1D_ERR_FAB_BAD_OP = 2,
    TN_L1D_ERR_FAB_DUP_BEAT = 3,
    TN_L1D_ERR_FAB_CREDIT = 4,
    TN_L1D_ERR_FAB_CREDIT_RET = 5,
    TN_L1D_ERR_FAB_BAD_STATE = 6,
    TN_L1D_ERR_POISON_FILL = 7,
    TN_L1D_ERR_ECC_UNCORR = 8,
    TN_L1D_ERR_TAG_LOST = 9,
    TN_L1D_ERR_DIRTY_LOST = 10,
    TN_L1D_ERR_LD_MISALIGNED = 11,
    TN_L1D_ERR_RETIRE_FREE = 12,
    TN_L1D_ERR_LQ_BUSY = 13,
    TN_L1D_ERR_TXN_NO_BEGIN = 14,
    TN_L1D_ERR_TXN_NO_TXN = 15,
    TN_L1D_ERR_TXN_NOTICED = 16,
    TN_L1D_ERR_TXN_ACK = 17,
    TN_L1D_ERR_TXN_ABORTING = 18,
    TN_L1D_ERR_UNC_TXN = 19,
    TN_L1D_ERR_STALE_CONFLICT = 20,
    TN_L1D_ERR_ST_MISALIGNED = 21,
    TN_L1D_ERR_TXN_SUSPEND = 22,
    TN_L1D_ERR_TXN_RESUME = 23,
    TN_L1D_ERR_TXN_SUSPENDED = 24,
    TN_L1D_ERR_FAB_BAD_MARK = 25,
    TN_L1D_ERR_FAB_MARK_SPLIT = 26
};

/* IRQ_ENABLE and IRQ_STATUS */
#define TN_L1D_IRQ_ERR                  (1u << 0)
#define TN_L1D_IRQ_CNT_WRAP             (1u << 1)

/* Event counters: one per event_e entry of tn_pkg, in the same order */
#define TN_L1D_CNT_BASE                 0x100u
#define TN_L1D_CNT(index)               (TN_L1D_CNT_BASE + 4u * (uint32_t)(index))
#define TN_L1D_SCNT_BASE                0x300u
#define TN_L1D_SCNT(index)              (TN_L1D_SCNT_BASE + 4u * (uint32_t)(index))

enum tn_l1d_event {
    TN_L1D_EV_LD0_HIT = 0,
    TN_L1D_EV_LD1_HIT = 1,
    TN_L1D_EV_LD0_MISS = 2,
    TN_L1D_EV_LD1_MISS = 3,
    TN_L1D_EV_RPL_BANK = 4,
    TN_L1D_EV_RPL_INSTALL = 5,
    TN_L1D_EV_RPL_SMB = 6,
    TN_L1D_EV_RPL_WB = 7,
    TN_L1D_EV_RPL_MSHR_FULL = 8,
    TN_L1D_EV_RPL_MERGE_FULL = 9,
    TN_L1D_EV_RPL_TAG = 10,
    TN_L1D_EV_ST_ACCEPT = 11,
    TN_L1D_EV_FILL = 12,
    TN_L1D_EV_WRITEBACK = 13,
    TN_L1D_EV_WRITECLEAN = 14,
    TN_L1D_EV_SNP_SHARED = 15,
    TN_L1D_EV_SNP_INV_PEER = 16,
    TN_L1D_EV_SNP_INV_EVICT = 17,
    TN_L1D_EV_SNP_DATA = 18,
    TN_L1D_EV_TXN_BEGIN = 19,
    TN_L1D_EV_TXN_COMMIT = 20,
    TN_L1D_EV_ABT_CONFLICT = 21,
    TN_L1D_EV_ABT_CAPACITY = 22,
    TN_L1D_EV_ABT_SIGNATURE = 23,
    TN_L1D_EV_ABT_UNCACHEABLE = 24,
    TN_L1D_EV_ABT_NEST = 25,
    TN_L1D_EV_ABT_ILLEGAL = 26,
    TN_L1D_EV_ABT_UNCORR = 27,
    TN_L1D_EV_ABT_POISON = 28,
    TN_L1D_EV_ABT_EXPLICIT = 29,
    TN_L1D_EV_SNP_SPEC_SAFE = 30,
    TN_L1D_EV_SIG_INSERT = 31,
    TN_L1D_EV_SIG_HIT = 32,
    TN_L1D_EV_PF_ISSUE = 33,
    TN_L1D_EV_PF_USEFUL = 34,
    TN_L1D_EV_ECC_CORR = 35,
    TN_L1D_EV_ECC_UNCORR = 36,
    TN_L1D_EV_TAG_REPAIR = 37,
    TN_L1D_EV_BAD_FABRIC = 38,
    TN_L1D_EV_BAD_CORE = 39,
    TN_L1D_EV_BAD_TXN = 40,
    TN_L1D_EV_STALE_CONFLICT = 41,
    TN_L1D_EV_NOTICE = 42,
    TN_L1D_EV_TXN_SUSPEND = 43,
    TN_L1D_EV_RPL_TXN = 44,
    TN_L1D_EV_ABT_SUSP = 45,
    TN_L1D_EV_RSX_MARKED_NOTICE = 46,
    TN_L1D_EV_RSX_MARKED_WB = 47,
    TN_L1D_EV_RSX_CLEAR = 48,
    TN_L1D_EV_RSX_OLD_MARK = 49,
    TN_L1D_EV_RSX_MARK_INSTALL = 50,
    TN_L1D_EV_RSX_SIG_TRACK = 51,
    TN_L1D_EV_COUNT = 52
};

/* Two-thread event counters: SCNT[i] at TN_L1D_SCNT(i) */
enum tn_l1d_smt_event {
    TN_L1D_SEV_T0_ABT_SIBLING = 0,
    TN_L1D_SEV_T1_TXN_BEGIN = 1,
    TN_L1D_SEV_T1_TXN_COMMIT = 2,
    TN_L1D_SEV_T1_ABT_CONFLICT = 3,
    TN_L1D_SEV_T1_ABT_CAPACITY = 4,
    TN_L1D_SEV_T1_ABT_SIGNATURE = 5,
    TN_L1D_SEV_T1_ABT_UNCACHEABLE = 6,
    TN_L1D_SEV_T1_ABT_NEST = 7,
    TN_L1D_SEV_T1_ABT_ILLEGAL = 8,
    TN_L1D_SEV_T1_ABT_UNCORR = 9,
    TN_L1D_SEV_T1_ABT_POISON = 10,
    TN_L1D_SEV_T1_ABT_EXPLICIT = 11,
    TN_L1D_SEV_T1_TXN_SUSPEND = 12,
    TN_L1D_SEV_T1_ABT_SUSP = 13,
    TN_L1D_SEV_T1_ABT_SIBLING = 14,
    TN_L1D_SEV_T0_ABT_MARK = 15,
    TN_L1D_SEV_T1_ABT_MARK = 16,
    TN_L1D_SEV_COUNT = 17
};

#endif
