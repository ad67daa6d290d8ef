#ifndef FRS_MODEL_H
#define FRS_MODEL_H

#include <stdint.h>

/* the simulator may build this model as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define FRS_M_L_MAX 24
#define FRS_M_LOG_N_MIN 1
#define FRS_M_LOG_N_MAX 16
#define FRS_M_WORDS_MAX 14

/* prime size choices for frs_m_params_new */
#define FRS_M_SIZES_MIXED 0
#define FRS_M_SIZES_LARGE 1
#define FRS_M_SIZES_SMALL 2

/* coefficient patterns for frs_m_job_new */
#define FRS_M_PAT_RANDOM 0
#define FRS_M_PAT_MINUS_ONE 1
#define FRS_M_PAT_EXTREME 2
#define FRS_M_PAT_SMALL 3
#define FRS_M_PAT_LANES 4

/* codes of frs_m_check_coef */
#define FRS_M_CHK_OK 0
#define FRS_M_CHK_RANGE 1
#define FRS_M_CHK_RESIDUE 2

/* arithmetic */
uint64_t frs_m_mulmod(uint64_t a, uint64_t b, uint64_t q);
uint64_t frs_m_powmod(uint64_t a, uint64_t e, uint64_t q);
int frs_m_is_prime(uint64_t n);
uint64_t frs_m_find_psi(uint64_t q, int log_n, uint64_t seed);
uint64_t frs_m_brv(uint64_t k, int bits);

/* transforms on one limb, in place */
void frs_m_ntt_fwd(uint64_t *a, int log_n, uint64_t q, uint64_t psi);
void frs_m_ntt_inv(uint64_t *a, int log_n, uint64_t q, uint64_t psi);

/* parameter sets */
int frs_m_params_new(int log_n, int lvl, int is_signed, int sizes, int seed);
int frs_m_params_new_bits(int log_n, int lvl, int is_signed, int total_bits, int seed);
int frs_m_params_copy(int params);
void frs_m_params_free(int params);
void frs_m_params_set_cfg(int params, int log_n, int lvl, int is_signed);
void frs_m_params_set_limb(int params, int limb, uint64_t q, uint64_t psi);
int frs_m_params_log_n(int params);
int frs_m_params_lvl(int params);
int frs_m_params_signed(int params);
uint64_t frs_m_params_q(int params, int limb);
uint64_t frs_m_params_psi(int params, int limb);
int frs_m_params_set_composite(int params, int limb);
int frs_m_commit_check(int params, int log_n_max, int l_max, int *limb);

/* jobs */
int frs_m_job_new(int params, int lvl, int coef, int pattern, int seed);
void frs_m_job_free(int job);
int frs_m_job_log_n(int job);
int frs_m_job_lvl(int job);
int frs_m_job_words(int job);
uint64_t frs_m_job_in_word(int job, int limb, int k);
uint64_t frs_m_job_scr_word(int job, int limb, int j);
uint64_t frs_m_job_out_word(int job, int j, int w);
void frs_m_coef_put(int w, uint64_t value);
int frs_m_check_coef(int job, int j, int *limb);

/* crt of one coefficient, for the cross-check */
int frs_m_crt(int lvl, const uint64_t *q, const uint64_t *x, int is_signed, uint64_t *words);

#ifdef __cplusplus
}
#endif

#endif
