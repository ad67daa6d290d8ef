#ifndef FRS_NTT_MODEL_H
#define FRS_NTT_MODEL_H

#include <stdint.h>

/* the simulator may build this model as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define FRS_NTT_M_LOG_N_MIN 10
#define FRS_NTT_M_LOG_N_TOP 17
#define FRS_NTT_M_L_MAX 64

/* completion status and checks, as in the register header */
#define FRS_NTT_M_OK 0
#define FRS_NTT_M_BAD_JOB 1
#define FRS_NTT_M_PARAM 2
#define FRS_NTT_M_INPUT_RANGE 3
#define FRS_NTT_M_BUS_ERROR 4
#define FRS_NTT_M_ABORTED 5

/* source patterns of frs_ntt_m_fill */
#define FRS_NTT_M_PAT_RANDOM 0
#define FRS_NTT_M_PAT_EDGE 1
#define FRS_NTT_M_PAT_ZERO 2
#define FRS_NTT_M_PAT_MINUS_ONE 3
#define FRS_NTT_M_PAT_IMPULSE 4
#define FRS_NTT_M_PAT_INDEX 5

/* memory seen by the job model, provided by the caller's glue */
uint64_t frs_ntt_mem_rd64(uint64_t addr);
void frs_ntt_mem_wr64(uint64_t addr, uint64_t value);

/* arithmetic */
uint64_t frs_ntt_m_mulmod(uint64_t a, uint64_t b, uint64_t q);
uint64_t frs_ntt_m_powmod(uint64_t a, uint64_t e, uint64_t q);
uint64_t frs_ntt_m_invmod(uint64_t a, uint64_t q);
int frs_ntt_m_is_prime(uint64_t n);
uint64_t frs_ntt_m_prime(int log_n, int index);
uint64_t frs_ntt_m_small_prime(int log_n, int index);
uint64_t frs_ntt_m_find_psi(uint64_t q, int log_n, uint64_t seed);
uint64_t frs_ntt_m_composite(int log_n, uint64_t *psi);

/* transforms of one limb in natural order, in place */
void frs_ntt_m_cyclic(uint64_t *a, int log_n, uint64_t q, uint64_t omega);
void frs_ntt_m_forward(uint64_t *a, int log_n, uint64_t q, uint64_t psi);
void frs_ntt_m_inverse(uint64_t *a, int log_n, uint64_t q, uint64_t psi);
void frs_ntt_m_pass1(const uint64_t *src, uint64_t *scr, int inverse, int log_n, uint64_t q,
                     uint64_t psi);

/* memory images */
void frs_ntt_m_write_params(uint64_t prm, int l, int log_n, int size_kind, int seed);
void frs_ntt_m_fill(uint64_t addr, uint64_t prm, int log_n, int l, int pattern, int seed);
void frs_ntt_m_fill_marker(uint64_t addr, uint64_t words);

/* jobs */
int frs_ntt_m_job_new(int log_n_max);
void frs_ntt_m_job_free(int job);
void frs_ntt_m_job_set(int job, int inverse, int log_n, int l, int tag, uint64_t src,
                       uint64_t dst, uint64_t scr, uint64_t prm);
int frs_ntt_m_job_validate(int job);
void frs_ntt_m_job_corrupt_scratch(int job, int limb, int word, uint64_t value);
int frs_ntt_m_job_run(int job, int source_job);
int frs_ntt_m_job_status(int job);
int frs_ntt_m_job_limb(int job);
int frs_ntt_m_job_phase(int job);
int frs_ntt_m_job_check(int job);
uint64_t frs_ntt_m_job_dst_word(int job, int limb, int k);
uint64_t frs_ntt_m_job_scr_word(int job, int k);
int frs_ntt_m_job_check_dst(int job, int partial, int limbs, int reports);
int frs_ntt_m_job_check_scr(int job, int reports);
int frs_ntt_m_job_locate(int job, uint64_t addr, int is_write, int *phase);

#ifdef __cplusplus
}
#endif

#endif
