#ifndef FRS_KS_MODEL_H
#define FRS_KS_MODEL_H

#include <stdint.h>

/* the simulator may build this model as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define FRS_KS_M_LOG_N_MIN 10
#define FRS_KS_M_LOG_N_TOP 16
#define FRS_KS_M_L_TOP 24
#define FRS_KS_M_K_TOP 8

/* completion status, parameter checks, areas and steps, as in the register header */
#define FRS_KS_M_OK 0
#define FRS_KS_M_BAD_JOB 1
#define FRS_KS_M_PARAM 2
#define FRS_KS_M_INPUT_RANGE 3
#define FRS_KS_M_BUS_ERROR 4
#define FRS_KS_M_ABORTED 5

#define FRS_KS_M_CHK_Q_RANGE 1
#define FRS_KS_M_CHK_Q_EVEN 2
#define FRS_KS_M_CHK_Q_MOD 3
#define FRS_KS_M_CHK_PSI_RANGE 4
#define FRS_KS_M_CHK_PSI_ORDER 5
#define FRS_KS_M_CHK_DISTINCT 6
#define FRS_KS_M_CHK_INVERSE 7

#define FRS_KS_M_AREA_PARAM 0
#define FRS_KS_M_AREA_INPUT 1
#define FRS_KS_M_AREA_KEY 2
#define FRS_KS_M_AREA_SCRATCH 3
#define FRS_KS_M_AREA_OUTPUT 4

/* data patterns of the fill functions */
#define FRS_KS_M_PAT_RANDOM 0
#define FRS_KS_M_PAT_MINUS_ONE 1
#define FRS_KS_M_PAT_EDGE 2
#define FRS_KS_M_PAT_ZERO 3
#define FRS_KS_M_PAT_SMALL 4

/* prime choices of frs_ks_m_write_params */
#define FRS_KS_M_Q_LARGE 0
#define FRS_KS_M_Q_SMALL 1
#define FRS_KS_M_Q_MIXED 2

/* kinds of scratch limb, from frs_ks_m_scr_kind */
#define FRS_KS_M_SCR_Y 0
#define FRS_KS_M_SCR_EP 1
#define FRS_KS_M_SCR_EQ 2
#define FRS_KS_M_SCR_W 3
#define FRS_KS_M_SCR_Z 4

/* memory seen by the job model, provided by the caller's glue */
uint64_t frs_ks_mem_rd64(uint64_t addr);
void frs_ks_mem_wr64(uint64_t addr, uint64_t value);

/* arithmetic */
uint64_t frs_ks_m_mulmod(uint64_t a, uint64_t b, uint64_t q);
uint64_t frs_ks_m_powmod(uint64_t a, uint64_t e, uint64_t q);
uint64_t frs_ks_m_invmod(uint64_t a, uint64_t q);
int frs_ks_m_is_prime(uint64_t n);
uint64_t frs_ks_m_prime(int log_n, int index);
uint64_t frs_ks_m_small_prime(int log_n, int index);
uint64_t frs_ks_m_find_psi(uint64_t q, int log_n, uint64_t seed);
uint64_t frs_ks_m_composite(int log_n, int index, uint64_t *psi);
uint64_t frs_ks_m_brv(uint64_t k, int bits);

/* transforms of one limb: natural order to the NTT-domain word order and back */
void frs_ks_m_ntt(uint64_t *a, int log_n, uint64_t q, uint64_t psi);
void frs_ks_m_intt(uint64_t *a, int log_n, uint64_t q, uint64_t psi);
void frs_ks_m_ntt_direct(const uint64_t *a, uint64_t *out, int log_n, uint64_t q, uint64_t psi);

/* job geometry */
int frs_ks_m_dnum(int l, int alpha);
uint64_t frs_ks_m_area_bytes(int log_n, int l, int kl, int k, int alpha, int area);
int frs_ks_m_scr_limbs(int l, int k, int alpha);
int frs_ks_m_scr_kind(int l, int k, int alpha, int limb, int *digit, int *target);
int frs_ks_m_scr_limb(int l, int k, int alpha, int kind, int part_or_digit, int target);

/* memory images */
void frs_ks_m_mem_write(uint64_t addr, const uint64_t *words, uint64_t count);
void frs_ks_m_mem_read(uint64_t addr, uint64_t *words, uint64_t count);
uint64_t frs_ks_m_marker(uint64_t addr);
void frs_ks_m_fill_marker(uint64_t addr, uint64_t words);
void frs_ks_m_write_params(uint64_t prm, int kl, int k, int log_n, int kind, int seed);
void frs_ks_m_fill_input(uint64_t in, uint64_t prm, int log_n, int l, int pattern, int seed);
void frs_ks_m_fill_key(uint64_t key, uint64_t prm, int log_n, int l, int kl, int k, int alpha,
                       int pattern, int seed);

/* jobs */
int frs_ks_m_job_new(int log_n_max, int l_max, int k_max);
void frs_ks_m_job_free(int job);
void frs_ks_m_job_set(int job, int log_n, int l, int kl, int k, int alpha, int tag, uint64_t in,
                      uint64_t key, uint64_t prm, uint64_t scr, uint64_t out);
int frs_ks_m_job_validate(int job);
void frs_ks_m_job_corrupt_scratch(int job, int limb, int word, uint64_t value);
int frs_ks_m_job_run(int job, int source_job, int source_limb);
int frs_ks_m_job_status(int job);
int frs_ks_m_job_limb(int job);
int frs_ks_m_job_step(int job);
int frs_ks_m_job_check(int job);
int frs_ks_m_job_area(int job);
uint64_t frs_ks_m_job_modulus(int job, int entry);
uint64_t frs_ks_m_job_out_word(int job, int limb, int k);
uint64_t frs_ks_m_job_scr_word(int job, int limb, int k);
int frs_ks_m_job_check_out(int job, int partial, int reports);
int frs_ks_m_job_check_scr(int job, int partial, int reports);

#ifdef __cplusplus
}
#endif

#endif
