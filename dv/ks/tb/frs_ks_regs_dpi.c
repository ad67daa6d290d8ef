#include "frs_ks_regs.h"

/* the simulator may build this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* offsets */
unsigned frs_ks_r_id(void) { return FRS_KS_ID; }
unsigned frs_ks_r_version(void) { return FRS_KS_VERSION; }
unsigned frs_ks_r_build(void) { return FRS_KS_BUILD; }
unsigned frs_ks_r_status(void) { return FRS_KS_STATUS; }
unsigned frs_ks_r_job_cfg(void) { return FRS_KS_JOB_CFG; }
unsigned frs_ks_r_job_tag(void) { return FRS_KS_JOB_TAG; }
unsigned frs_ks_r_job_in_lo(void) { return FRS_KS_JOB_IN_LO; }
unsigned frs_ks_r_job_in_hi(void) { return FRS_KS_JOB_IN_HI; }
unsigned frs_ks_r_job_key_lo(void) { return FRS_KS_JOB_KEY_LO; }
unsigned frs_ks_r_job_key_hi(void) { return FRS_KS_JOB_KEY_HI; }
unsigned frs_ks_r_job_prm_lo(void) { return FRS_KS_JOB_PRM_LO; }
unsigned frs_ks_r_job_prm_hi(void) { return FRS_KS_JOB_PRM_HI; }
unsigned frs_ks_r_job_scr_lo(void) { return FRS_KS_JOB_SCR_LO; }
unsigned frs_ks_r_job_scr_hi(void) { return FRS_KS_JOB_SCR_HI; }
unsigned frs_ks_r_job_out_lo(void) { return FRS_KS_JOB_OUT_LO; }
unsigned frs_ks_r_job_out_hi(void) { return FRS_KS_JOB_OUT_HI; }
unsigned frs_ks_r_submit(void) { return FRS_KS_SUBMIT; }
unsigned frs_ks_r_abort(void) { return FRS_KS_ABORT; }
unsigned frs_ks_r_cpl_info(void) { return FRS_KS_CPL_INFO; }
unsigned frs_ks_r_cpl_detail(void) { return FRS_KS_CPL_DETAIL; }
unsigned frs_ks_r_cpl_cycles(void) { return FRS_KS_CPL_CYCLES; }
unsigned frs_ks_r_cpl_pop(void) { return FRS_KS_CPL_POP; }
unsigned frs_ks_r_irq_status(void) { return FRS_KS_IRQ_STATUS; }
unsigned frs_ks_r_irq_enable(void) { return FRS_KS_IRQ_ENABLE; }
unsigned frs_ks_r_perf_cycles(void) { return FRS_KS_PERF_CYCLES; }
unsigned frs_ks_r_perf_lane_busy(void) { return FRS_KS_PERF_LANE_BUSY; }
unsigned frs_ks_r_perf_rd_beats(void) { return FRS_KS_PERF_RD_BEATS; }
unsigned frs_ks_r_perf_wr_beats(void) { return FRS_KS_PERF_WR_BEATS; }
unsigned frs_ks_r_perf_bconv_busy(void) { return FRS_KS_PERF_BCONV_BUSY; }

/* constants */
unsigned frs_ks_v_id(void) { return FRS_KS_ID_VALUE; }
unsigned frs_ks_v_version(void) { return FRS_KS_VERSION_VALUE; }
unsigned frs_ks_v_irq_cpl(void) { return FRS_KS_IRQ_CPL; }
unsigned frs_ks_v_running(void) { return FRS_KS_STATUS_RUNNING; }
unsigned frs_ks_v_cpl_valid(void) { return FRS_KS_CPL_VALID; }

/* field packing */
unsigned frs_ks_f_job_cfg(int log_n, int l, int kl, int k, int alpha)
{
  return FRS_KS_CFG_LOGN(log_n) | FRS_KS_CFG_L(l) | FRS_KS_CFG_KL(kl) | FRS_KS_CFG_K(k) |
         FRS_KS_CFG_ALPHA(alpha);
}

/* field extraction */
unsigned frs_ks_f_build_log_n_max(unsigned v) { return FRS_KS_BUILD_LOG_N_MAX(v); }
unsigned frs_ks_f_build_l_max(unsigned v) { return FRS_KS_BUILD_L_MAX(v); }
unsigned frs_ks_f_build_k_max(unsigned v) { return FRS_KS_BUILD_K_MAX(v); }
unsigned frs_ks_f_build_num_bf(unsigned v) { return FRS_KS_BUILD_NUM_BF(v); }
unsigned frs_ks_f_status_jobs(unsigned v) { return FRS_KS_STATUS_JOBS(v); }
unsigned frs_ks_f_status_cpls(unsigned v) { return FRS_KS_STATUS_CPLS(v); }
unsigned frs_ks_f_status_running(unsigned v) { return (v & FRS_KS_STATUS_RUNNING) != 0; }
unsigned frs_ks_f_cpl_tag(unsigned v) { return FRS_KS_CPL_TAG(v); }
unsigned frs_ks_f_cpl_status(unsigned v) { return FRS_KS_CPL_STATUS(v); }
unsigned frs_ks_f_cpl_valid(unsigned v) { return (v & FRS_KS_CPL_VALID) != 0; }
unsigned frs_ks_f_cpl_limb(unsigned v) { return FRS_KS_CPL_LIMB(v); }
unsigned frs_ks_f_cpl_step(unsigned v) { return FRS_KS_CPL_STEP(v); }
unsigned frs_ks_f_cpl_check(unsigned v) { return FRS_KS_CPL_CHECK(v); }
unsigned frs_ks_f_cpl_area(unsigned v) { return FRS_KS_CPL_AREA(v); }
unsigned frs_ks_f_cpl_channel(unsigned v) { return FRS_KS_CPL_CHANNEL(v); }
unsigned frs_ks_f_cpl_resp(unsigned v) { return FRS_KS_CPL_RESP(v); }

/* the detail word that a completion entry should carry */
unsigned frs_ks_f_detail(int limb, int step, int check, int area, int channel, int resp)
{
  return ((unsigned)limb & 0x7FFu) | (((unsigned)step & 0x7u) << 12) |
         (((unsigned)check & 0x7u) << 16) | (((unsigned)area & 0x7u) << 20) |
         (((unsigned)channel & 0x1u) << 24) | (((unsigned)resp & 0x3u) << 26);
}

/* codes */
unsigned frs_ks_c_st_ok(void) { return FRS_KS_ST_OK; }
unsigned frs_ks_c_st_bad_job(void) { return FRS_KS_ST_BAD_JOB; }
unsigned frs_ks_c_st_param(void) { return FRS_KS_ST_PARAM; }
unsigned frs_ks_c_st_input_range(void) { return FRS_KS_ST_INPUT_RANGE; }
unsigned frs_ks_c_st_bus_error(void) { return FRS_KS_ST_BUS_ERROR; }
unsigned frs_ks_c_st_aborted(void) { return FRS_KS_ST_ABORTED; }

#ifdef __cplusplus
}
#endif
