#ifndef FRS_REGS_H
#define FRS_REGS_H

/* register offsets */
#define FRS_ID            0x000u
#define FRS_VERSION       0x004u
#define FRS_BUILD         0x008u
#define FRS_JOB_CFG       0x020u
#define FRS_JOB_TAG       0x024u
#define FRS_JOB_IN_LO     0x028u
#define FRS_JOB_IN_HI     0x02Cu
#define FRS_JOB_SCR_LO    0x030u
#define FRS_JOB_SCR_HI    0x034u
#define FRS_JOB_OUT_LO    0x038u
#define FRS_JOB_OUT_HI    0x03Cu
#define FRS_SUBMIT        0x040u
#define FRS_ABORT         0x044u
#define FRS_QUEUE_STATUS  0x048u
#define FRS_CPL_INFO      0x050u
#define FRS_CPL_GEN       0x054u
#define FRS_CPL_CYCLES    0x058u
#define FRS_CPL_POP       0x05Cu
#define FRS_IRQ_STATUS    0x060u
#define FRS_IRQ_ENABLE    0x064u
#define FRS_PERF_XFORM    0x070u
#define FRS_PERF_BFLY     0x074u
#define FRS_PERF_RECON    0x078u
#define FRS_SLOT_STATUS(s) (0x080u + 0x10u * (unsigned)(s))
#define FRS_SLOT_FAIL(s)   (0x084u + 0x10u * (unsigned)(s))
#define FRS_SLOT_INFO(s)   (0x088u + 0x10u * (unsigned)(s))
#define FRS_COMMIT        0x0C0u
#define FRS_SHADOW_CFG(s)       (0x800u + 0x200u * (unsigned)(s))
#define FRS_SHADOW_Q_LO(s, i)   (0x880u + 0x200u * (unsigned)(s) + 0x10u * (unsigned)(i))
#define FRS_SHADOW_Q_HI(s, i)   (0x884u + 0x200u * (unsigned)(s) + 0x10u * (unsigned)(i))
#define FRS_SHADOW_PSI_LO(s, i) (0x888u + 0x200u * (unsigned)(s) + 0x10u * (unsigned)(i))
#define FRS_SHADOW_PSI_HI(s, i) (0x88Cu + 0x200u * (unsigned)(s) + 0x10u * (unsigned)(i))

#define FRS_ID_VALUE      0x46525343u
#define FRS_VERSION_VALUE 0x00010000u

/* BUILD */
#define FRS_BUILD_LOGN_MAX(v) ((v) & 0x1Fu)
#define FRS_BUILD_L_MAX(v)    (((v) >> 8) & 0x1Fu)
#define FRS_BUILD_NUM_BF(v)   (((v) >> 16) & 0xFu)

/* JOB_CFG and SHADOW_CFG */
#define FRS_JOB_CFG_VALUE(slot, logn, lvl, coef) \
  (((unsigned)(slot) & 0x3u) | (((unsigned)(logn) & 0x1Fu) << 4) | \
   (((unsigned)(lvl) & 0x1Fu) << 12) | (((unsigned)(coef) & 0x1u) << 20))
#define FRS_SHADOW_CFG_VALUE(logn, lvl, sgn) \
  (((unsigned)(logn) & 0x1Fu) | (((unsigned)(lvl) & 0x1Fu) << 8) | \
   (((unsigned)(sgn) & 0x1u) << 16))
#define FRS_HI_BIG        (1u << 4)

/* QUEUE_STATUS */
#define FRS_QS_JOBS(v)    ((v) & 0x1Fu)
#define FRS_QS_CPL(v)     (((v) >> 8) & 0x1Fu)
#define FRS_QS_BUSY(v)    (((v) >> 16) & 0x1u)

/* CPL_INFO and CPL_GEN */
#define FRS_CPL_TAG(v)    ((v) & 0xFFFFu)
#define FRS_CPL_STATUS(v) (((v) >> 16) & 0xFFu)
#define FRS_CPL_CHAN(v)   (((v) >> 24) & 0x1u)
#define FRS_CPL_RESP(v)   (((v) >> 25) & 0x3u)
#define FRS_CPL_VALID(v)  (((v) >> 31) & 0x1u)
#define FRS_CPL_GEN_GEN(v)  ((v) & 0xFFFFu)
#define FRS_CPL_GEN_SLOT(v) (((v) >> 16) & 0x3u)

/* job status */
#define FRS_ST_OK           0u
#define FRS_ST_BAD_JOB      1u
#define FRS_ST_SLOT_INVALID 2u
#define FRS_ST_INPUT_RANGE  3u
#define FRS_ST_BUS_ERROR    4u
#define FRS_ST_ABORTED      5u
#define FRS_CHAN_R          0u
#define FRS_CHAN_B          1u
#define FRS_RESP_SLVERR     2u
#define FRS_RESP_DECERR     3u

/* IRQ_STATUS and IRQ_ENABLE */
#define FRS_IRQ_CPL       (1u << 0)
#define FRS_IRQ_COMMIT    (1u << 1)

/* SLOT_STATUS, SLOT_FAIL, SLOT_INFO */
#define FRS_SS_STATE(v)   ((v) & 0x3u)
#define FRS_SS_LOCK(v)    (((v) >> 4) & 0x1Fu)
#define FRS_SS_GEN(v)     (((v) >> 16) & 0xFFFFu)
#define FRS_SF_CODE(v)    ((v) & 0xFu)
#define FRS_SF_LIMB(v)    (((v) >> 8) & 0x1Fu)
#define FRS_SI_LOGN(v)    ((v) & 0x1Fu)
#define FRS_SI_LVL(v)     (((v) >> 8) & 0x1Fu)
#define FRS_SI_SIGNED(v)  (((v) >> 16) & 0x1u)

#define FRS_SLOT_INVALID  0u
#define FRS_SLOT_PENDING  1u
#define FRS_SLOT_DERIVING 2u
#define FRS_SLOT_VALID    3u

/* commit failure codes */
#define FRS_FAIL_NONE           0u
#define FRS_FAIL_LOGN           1u
#define FRS_FAIL_LEVEL          2u
#define FRS_FAIL_MOD_RANGE      3u
#define FRS_FAIL_MOD_CONGRUENCE 4u
#define FRS_FAIL_ROOT           5u
#define FRS_FAIL_DUPLICATE      6u
#define FRS_FAIL_INVERSE        7u

#endif
