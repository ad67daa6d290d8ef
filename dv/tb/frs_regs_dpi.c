#include "frs_regs.h"

/* the simulator may build this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* offsets */
unsigned frs_r_id(void) { return FRS_ID; }
unsigned frs_r_version(void) { return FRS_VERSION; }
unsigned frs_r_build(void) { return FRS_BUILD; }
unsigned frs_r_job_cfg(void) { return FRS_JOB_CFG; }
unsigned frs_r_job_tag(void) { return FRS_JOB_TAG; }
unsigned frs_r_job_in_lo(void) { return FRS_JOB_IN_LO; }
unsigned frs_r_job_in_hi(void) { return FRS_JOB_IN_HI; }
unsigned frs_r_job_scr_lo(void) { return FRS_JOB_SCR_LO; }
unsigned frs_r_job_scr_hi(void) { return FRS_JOB_SCR_HI; }
unsigned frs_r_job_out_lo(void) { return FRS_JOB_OUT_LO; }
unsigned frs_r_job_out_hi(void) { return FRS_JOB_OUT_HI; }
unsigned frs_r_submit(void) { return FRS_SUBMIT; }
unsigned frs_r_abort(void) { return FRS_ABORT; }
unsigned frs_r_queue_status(void) { return FRS_QUEUE_STATUS; }
unsigned frs_r_cpl_info(void) { return FRS_CPL_INFO; }
unsigned frs_r_cpl_gen(void) { return FRS_CPL_GEN; }
unsigned frs_r_cpl_cycles(void) { return FRS_CPL_CYCLES; }
unsigned frs_r_cpl_pop(void) { return FRS_CPL_POP; }
unsigned frs_r_irq_status(void) { return FRS_IRQ_STATUS; }
unsigned frs_r_irq_enable(void) { return FRS_IRQ_ENABLE; }
unsigned frs_r_perf_xform(void) { return FRS_PERF_XFORM; }
unsigned frs_r_perf_bfly(void) { return FRS_PERF_BFLY; }
unsigned frs_r_perf_recon(void) { return FRS_PERF_RECON; }
unsigned frs_r_slot_status(int slot) { return FRS_SLOT_STATUS(slot); }
unsigned frs_r_slot_fail(int slot) { return FRS_SLOT_FAIL(slot); }
unsigned frs_r_slot_info(int slot) { return FRS_SLOT_INFO(slot); }
unsigned frs_r_commit(void) { return FRS_COMMIT; }
unsigned frs_r_shadow_cfg(int slot) { return FRS_SHADOW_CFG(slot); }
unsigned frs_r_shadow_q_lo(int slot, int limb) { return FRS_SHADOW_Q_LO(slot, limb); }
unsigned frs_r_shadow_q_hi(int slot, int limb) { return FRS_SHADOW_Q_HI(slot, limb); }
unsigned frs_r_shadow_psi_lo(int slot, int limb) { return FRS_SHADOW_PSI_LO(slot, limb); }
unsigned frs_r_shadow_psi_hi(int slot, int limb) { return FRS_SHADOW_PSI_HI(slot, limb); }

/* constants */
unsigned frs_v_id(void) { return FRS_ID_VALUE; }
unsigned frs_v_version(void) { return FRS_VERSION_VALUE; }
unsigned frs_v_hi_big(void) { return FRS_HI_BIG; }
unsigned frs_v_irq_cpl(void) { return FRS_IRQ_CPL; }
unsigned frs_v_irq_commit(void) { return FRS_IRQ_COMMIT; }

/* field packing */
unsigned frs_f_job_cfg(int slot, int log_n, int lvl, int coef)
{
  return FRS_JOB_CFG_VALUE(slot, log_n, lvl, coef);
}

unsigned frs_f_shadow_cfg(int log_n, int lvl, int is_signed)
{
  return FRS_SHADOW_CFG_VALUE(log_n, lvl, is_signed);
}

/* field extraction */
unsigned frs_f_build_log_n_max(unsigned v) { return FRS_BUILD_LOGN_MAX(v); }
unsigned frs_f_build_l_max(unsigned v) { return FRS_BUILD_L_MAX(v); }
unsigned frs_f_build_num_bf(unsigned v) { return FRS_BUILD_NUM_BF(v); }
unsigned frs_f_qs_jobs(unsigned v) { return FRS_QS_JOBS(v); }
unsigned frs_f_qs_cpl(unsigned v) { return FRS_QS_CPL(v); }
unsigned frs_f_qs_busy(unsigned v) { return FRS_QS_BUSY(v); }
unsigned frs_f_cpl_tag(unsigned v) { return FRS_CPL_TAG(v); }
unsigned frs_f_cpl_status(unsigned v) { return FRS_CPL_STATUS(v); }
unsigned frs_f_cpl_chan(unsigned v) { return FRS_CPL_CHAN(v); }
unsigned frs_f_cpl_resp(unsigned v) { return FRS_CPL_RESP(v); }
unsigned frs_f_cpl_valid(unsigned v) { return FRS_CPL_VALID(v); }
unsigned frs_f_cpl_gen(unsigned v) { return FRS_CPL_GEN_GEN(v); }
unsigned frs_f_cpl_slot(unsigned v) { return FRS_CPL_GEN_SLOT(v); }
unsigned frs_f_ss_state(unsigned v) { return FRS_SS_STATE(v); }
unsigned frs_f_ss_lock(unsigned v) { return FRS_SS_LOCK(v); }
unsigned frs_f_ss_gen(unsigned v) { return FRS_SS_GEN(v); }
unsigned frs_f_sf_code(unsigned v) { return FRS_SF_CODE(v); }
unsigned frs_f_sf_limb(unsigned v) { return FRS_SF_LIMB(v); }
unsigned frs_f_si_log_n(unsigned v) { return FRS_SI_LOGN(v); }
unsigned frs_f_si_lvl(unsigned v) { return FRS_SI_LVL(v); }
unsigned frs_f_si_signed(unsigned v) { return FRS_SI_SIGNED(v); }

/* codes */
unsigned frs_c_st_ok(void) { return FRS_ST_OK; }
unsigned frs_c_st_bad_job(void) { return FRS_ST_BAD_JOB; }
unsigned frs_c_st_slot_invalid(void) { return FRS_ST_SLOT_INVALID; }
unsigned frs_c_st_input_range(void) { return FRS_ST_INPUT_RANGE; }
unsigned frs_c_st_bus_error(void) { return FRS_ST_BUS_ERROR; }
unsigned frs_c_st_aborted(void) { return FRS_ST_ABORTED; }
unsigned frs_c_chan_r(void) { return FRS_CHAN_R; }
unsigned frs_c_chan_b(void) { return FRS_CHAN_B; }
unsigned frs_c_resp_slverr(void) { return FRS_RESP_SLVERR; }
unsigned frs_c_resp_decerr(void) { return FRS_RESP_DECERR; }
unsigned frs_c_slot_invalid(void) { return FRS_SLOT_INVALID; }
unsigned frs_c_slot_pending(void) { return FRS_SLOT_PENDING; }
unsigned frs_c_slot_deriving(void) { return FRS_SLOT_DERIVING; }
unsigned frs_c_slot_valid(void) { return FRS_SLOT_VALID; }

#ifdef __cplusplus
}
#endif
