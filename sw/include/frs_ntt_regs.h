#ifndef FRS_NTT_REGS_H
#define FRS_NTT_REGS_H

#include <stdint.h>

/* register offsets */
#define FRS_NTT_ID              0x000u
#define FRS_NTT_VERSION         0x004u
#define FRS_NTT_BUILD           0x008u
#define FRS_NTT_STATUS          0x00Cu
#define FRS_NTT_JOB_CFG         0x020u
#define FRS_NTT_JOB_TAG         0x024u
#define FRS_NTT_JOB_SRC_LO      0x028u
#define FRS_NTT_JOB_SRC_HI      0x02Cu
#define FRS_NTT_JOB_DST_LO      0x030u
#define FRS_NTT_JOB_DST_HI      0x034u
#define FRS_NTT_JOB_SCR_LO      0x038u
#define FRS_NTT_JOB_SCR_HI      0x03Cu
#define FRS_NTT_JOB_PRM_LO      0x040u
#define FRS_NTT_JOB_PRM_HI      0x044u
#define FRS_NTT_SUBMIT          0x048u
#define FRS_NTT_ABORT           0x04Cu
#define FRS_NTT_CPL_INFO        0x050u
#define FRS_NTT_CPL_DETAIL      0x054u
#define FRS_NTT_CPL_CYCLES      0x058u
#define FRS_NTT_CPL_POP         0x05Cu
#define FRS_NTT_IRQ_STATUS      0x060u
#define FRS_NTT_IRQ_ENABLE      0x064u
#define FRS_NTT_PERF_CYCLES     0x070u
#define FRS_NTT_PERF_RD_BEATS   0x074u
#define FRS_NTT_PERF_WR_BEATS   0x078u
#define FRS_NTT_PERF_LANE_BUSY  0x07Cu

#define FRS_NTT_ID_VALUE        0x4652534Eu
#define FRS_NTT_VERSION_VALUE   0x00010000u

/* BUILD */
#define FRS_NTT_BUILD_LOG_N_MAX(v)   ((v) & 0x1Fu)
#define FRS_NTT_BUILD_NUM_LANES(v)   (((v) >> 8) & 0x1Fu)

/* STATUS */
#define FRS_NTT_STATUS_JOBS(v)       ((v) & 0xFu)
#define FRS_NTT_STATUS_CPLS(v)       (((v) >> 8) & 0xFu)
#define FRS_NTT_STATUS_RUNNING       (1u << 16)

/* JOB_CFG */
#define FRS_NTT_CFG_INVERSE          (1u << 0)
#define FRS_NTT_CFG_LOGN(n)          (((uint32_t)(n) & 0x1Fu) << 4)
#define FRS_NTT_CFG_L(l)             (((uint32_t)(l) & 0x7Fu) << 16)

/* CPL_INFO */
#define FRS_NTT_CPL_TAG(v)           ((v) & 0xFFFFu)
#define FRS_NTT_CPL_STATUS(v)        (((v) >> 16) & 0xFFu)
#define FRS_NTT_CPL_VALID            (1u << 31)

/* CPL_DETAIL */
#define FRS_NTT_CPL_LIMB(v)          ((v) & 0x3Fu)
#define FRS_NTT_CPL_PHASE(v)         (((v) >> 8) & 0x3u)
#define FRS_NTT_CPL_CHECK(v)         (((v) >> 12) & 0x7u)
#define FRS_NTT_CPL_CHANNEL(v)       (((v) >> 16) & 0x1u)
#define FRS_NTT_CPL_RESPONSE(v)      (((v) >> 18) & 0x3u)

/* IRQ_STATUS, IRQ_ENABLE */
#define FRS_NTT_IRQ_CPL              (1u << 0)

/* status codes */
#define FRS_NTT_ST_OK                0u
#define FRS_NTT_ST_BAD_JOB           1u
#define FRS_NTT_ST_PARAM             2u
#define FRS_NTT_ST_INPUT_RANGE       3u
#define FRS_NTT_ST_BUS_ERROR         4u
#define FRS_NTT_ST_ABORTED           5u

/* parameter checks */
#define FRS_NTT_CHK_Q_RANGE          1u
#define FRS_NTT_CHK_Q_EVEN           2u
#define FRS_NTT_CHK_Q_MOD            3u
#define FRS_NTT_CHK_PSI_RANGE        4u
#define FRS_NTT_CHK_PSI_ORDER        5u

/* phases */
#define FRS_NTT_PH_PARAM             0u
#define FRS_NTT_PH_PASS1             1u
#define FRS_NTT_PH_PASS2             2u

/* job limits */
#define FRS_NTT_LOGN_MIN             10u
#define FRS_NTT_L_MAX                64u
#define FRS_NTT_QUEUE_DEPTH          8u

#endif
