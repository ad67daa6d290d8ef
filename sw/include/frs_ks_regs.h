#ifndef FRS_KS_REGS_H
#define FRS_KS_REGS_H

#include <stdint.h>

/* register offsets */
#define FRS_KS_ID               0x000u
#define FRS_KS_VERSION          0x004u
#define FRS_KS_BUILD            0x008u
#define FRS_KS_STATUS           0x00Cu
#define FRS_KS_JOB_CFG          0x020u
#define FRS_KS_JOB_TAG          0x024u
#define FRS_KS_JOB_IN_LO        0x028u
#define FRS_KS_JOB_IN_HI        0x02Cu
#define FRS_KS_JOB_KEY_LO       0x030u
#define FRS_KS_JOB_KEY_HI       0x034u
#define FRS_KS_JOB_PRM_LO       0x038u
#define FRS_KS_JOB_PRM_HI       0x03Cu
#define FRS_KS_JOB_SCR_LO       0x040u
#define FRS_KS_JOB_SCR_HI       0x044u
#define FRS_KS_JOB_OUT_LO       0x048u
#define FRS_KS_JOB_OUT_HI       0x04Cu
#define FRS_KS_SUBMIT           0x050u
#define FRS_KS_ABORT            0x054u
#define FRS_KS_CPL_INFO         0x058u
#define FRS_KS_CPL_DETAIL       0x05Cu
#define FRS_KS_CPL_CYCLES       0x060u
#define FRS_KS_CPL_POP          0x064u
#define FRS_KS_IRQ_STATUS       0x068u
#define FRS_KS_IRQ_ENABLE       0x06Cu
#define FRS_KS_PERF_CYCLES      0x070u
#define FRS_KS_PERF_LANE_BUSY   0x074u
#define FRS_KS_PERF_RD_BEATS    0x078u
#define FRS_KS_PERF_WR_BEATS    0x07Cu
#define FRS_KS_PERF_BCONV_BUSY  0x080u

#define FRS_KS_ID_VALUE         0x4652534Bu
#define FRS_KS_VERSION_VALUE    0x00000001u

/* BUILD */
#define FRS_KS_BUILD_LOG_N_MAX(v)   ((v) & 0x1Fu)
#define FRS_KS_BUILD_L_MAX(v)       (((v) >> 8) & 0x1Fu)
#define FRS_KS_BUILD_K_MAX(v)       (((v) >> 16) & 0xFu)
#define FRS_KS_BUILD_NUM_BF(v)      (((v) >> 24) & 0xFu)

/* STATUS */
#define FRS_KS_STATUS_JOBS(v)       ((v) & 0xFu)
#define FRS_KS_STATUS_CPLS(v)       (((v) >> 8) & 0xFu)
#define FRS_KS_STATUS_RUNNING       (1u << 16)

/* JOB_CFG */
#define FRS_KS_CFG_LOGN(n)          ((uint32_t)(n) & 0x1Fu)
#define FRS_KS_CFG_L(l)             (((uint32_t)(l) & 0x1Fu) << 8)
#define FRS_KS_CFG_KL(l)            (((uint32_t)(l) & 0x1Fu) << 16)
#define FRS_KS_CFG_K(k)             (((uint32_t)(k) & 0xFu) << 24)
#define FRS_KS_CFG_ALPHA(a)         (((uint32_t)(a) & 0xFu) << 28)

/* CPL_INFO */
#define FRS_KS_CPL_TAG(v)           ((v) & 0xFFFFu)
#define FRS_KS_CPL_STATUS(v)        (((v) >> 16) & 0xFFu)
#define FRS_KS_CPL_VALID            (1u << 31)

/* CPL_DETAIL */
#define FRS_KS_CPL_LIMB(v)          ((v) & 0x7FFu)
#define FRS_KS_CPL_STEP(v)          (((v) >> 12) & 0x7u)
#define FRS_KS_CPL_CHECK(v)         (((v) >> 16) & 0x7u)
#define FRS_KS_CPL_AREA(v)          (((v) >> 20) & 0x7u)
#define FRS_KS_CPL_CHANNEL(v)       (((v) >> 24) & 0x1u)
#define FRS_KS_CPL_RESP(v)          (((v) >> 26) & 0x3u)

/* IRQ_STATUS, IRQ_ENABLE */
#define FRS_KS_IRQ_CPL              (1u << 0)

/* status codes */
#define FRS_KS_ST_OK                0u
#define FRS_KS_ST_BAD_JOB           1u
#define FRS_KS_ST_PARAM             2u
#define FRS_KS_ST_INPUT_RANGE       3u
#define FRS_KS_ST_BUS_ERROR         4u
#define FRS_KS_ST_ABORTED           5u

/* parameter checks */
#define FRS_KS_CHK_Q_RANGE          1u
#define FRS_KS_CHK_Q_EVEN           2u
#define FRS_KS_CHK_Q_MOD            3u
#define FRS_KS_CHK_PSI_RANGE        4u
#define FRS_KS_CHK_PSI_ORDER        5u
#define FRS_KS_CHK_DISTINCT         6u
#define FRS_KS_CHK_INVERSE          7u

/* areas of CPL_DETAIL */
#define FRS_KS_AREA_PARAM           0u
#define FRS_KS_AREA_INPUT           1u
#define FRS_KS_AREA_KEY             2u
#define FRS_KS_AREA_SCRATCH         3u
#define FRS_KS_AREA_OUTPUT          4u

/* steps of CPL_DETAIL */
#define FRS_KS_STEP_SETUP           0u
#define FRS_KS_STEP_MODUP           1u
#define FRS_KS_STEP_PTGT            2u
#define FRS_KS_STEP_MODDOWN         3u
#define FRS_KS_STEP_QTGT            4u

#endif
