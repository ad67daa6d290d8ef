#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "frs_ntt_model.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef unsigned __int128 u128;

#define MAX_JOBS 128
#define MAX_CORRUPT 8
#define MARKER 0xDEAD000000000000ull
#define AREA_TOP (1ull << 40)

static void model_fail(const char *what)
{
  fprintf(stderr, "frs_ntt_model: %s\n", what);
  fflush(stderr);
}

/* splitmix64, so images are the same on every host */
static uint64_t next_random(uint64_t *state)
{
  uint64_t z = (*state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

/* arithmetic */

uint64_t frs_ntt_m_mulmod(uint64_t a, uint64_t b, uint64_t q)
{
  return (uint64_t)(((u128)a * b) % q);
}

static uint64_t addmod(uint64_t a, uint64_t b, uint64_t q)
{
  return (uint64_t)(((u128)a + b) % q);
}

static uint64_t submod(uint64_t a, uint64_t b, uint64_t q)
{
  return a >= b ? a - b : (uint64_t)((u128)a + q - b);
}

uint64_t frs_ntt_m_powmod(uint64_t a, uint64_t e, uint64_t q)
{
  uint64_t result = 1 % q;
  a %= q;
  while (e) {
    if (e & 1)
      result = frs_ntt_m_mulmod(result, a, q);
    a = frs_ntt_m_mulmod(a, a, q);
    e >>= 1;
  }
  return result;
}

uint64_t frs_ntt_m_invmod(uint64_t a, uint64_t q)
{
  int64_t t = 0, new_t = 1;
  int64_t r = (int64_t)q, new_r = (int64_t)(a % q);
  while (new_r) {
    int64_t quotient = r / new_r;
    int64_t swap = t - quotient * new_t;
    t = new_t;
    new_t = swap;
    swap = r - quotient * new_r;
    r = new_r;
    new_r = swap;
  }
  if (r != 1)
    return 0;
  return t < 0 ? (uint64_t)(t + (int64_t)q) : (uint64_t)t;
}

/* Miller-Rabin with the bases that decide every 64-bit number */
int frs_ntt_m_is_prime(uint64_t n)
{
  static const uint64_t bases[] = {2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37};
  uint64_t d;
  int s = 0;

  if (n < 2)
    return 0;
  for (unsigned i = 0; i < sizeof bases / sizeof bases[0]; i++) {
    if (n == bases[i])
      return 1;
    if (n % bases[i] == 0)
      return 0;
  }
  d = n - 1;
  while (!(d & 1)) {
    d >>= 1;
    s++;
  }
  for (unsigned i = 0; i < sizeof bases / sizeof bases[0]; i++) {
    uint64_t x = frs_ntt_m_powmod(bases[i], d, n);
    int composite = 1;
    if (x == 1 || x == n - 1)
      continue;
    for (int r = 1; r < s; r++) {
      x = frs_ntt_m_mulmod(x, x, n);
      if (x == n - 1) {
        composite = 0;
        break;
      }
    }
    if (composite)
      return 0;
  }
  return 1;
}

/* index-th largest prime below 2^36 that is 1 mod 2N */
uint64_t frs_ntt_m_prime(int log_n, int index)
{
  uint64_t step = 1ull << (log_n + 1);
  uint64_t q = (1ull << 36) - step + 1;
  for (; q > step; q -= step)
    if (frs_ntt_m_is_prime(q) && index-- == 0)
      return q;
  return 0;
}

/* index-th smallest prime that is 1 mod 2N */
uint64_t frs_ntt_m_small_prime(int log_n, int index)
{
  uint64_t step = 1ull << (log_n + 1);
  for (uint64_t q = step + 1; q < (1ull << 36); q += step)
    if (frs_ntt_m_is_prime(q) && index-- == 0)
      return q;
  return 0;
}

/* a root with psi^N = -1, for prime q */
uint64_t frs_ntt_m_find_psi(uint64_t q, int log_n, uint64_t seed)
{
  uint64_t n = 1ull << log_n;
  uint64_t state = seed;
  if (q < 3 || (q - 1) % (2 * n))
    return 0;
  for (int tries = 0; tries < 1000; tries++) {
    uint64_t g = 2 + next_random(&state) % (q - 3);
    uint64_t psi = frs_ntt_m_powmod(g, (q - 1) / (2 * n), q);
    if (frs_ntt_m_powmod(psi, n, q) == q - 1)
      return psi;
  }
  return 0;
}

/* q = p1 p2 below 2^36 with both factors 1 mod 2N, psi joined by the CRT; 0 if none fits */
uint64_t frs_ntt_m_composite(int log_n, uint64_t *psi)
{
  uint64_t step = 1ull << (log_n + 1);
  uint64_t p1 = frs_ntt_m_small_prime(log_n, 0);
  uint64_t p2 = 0;
  uint64_t q, psi1, psi2, inv;

  if (!p1)
    return 0;
  for (uint64_t c = step + 1; c * p1 < (1ull << 36); c += step)
    if (c != p1 && frs_ntt_m_is_prime(c))
      p2 = c;
  if (!p2)
    return 0;
  q = p1 * p2;
  psi1 = frs_ntt_m_find_psi(p1, log_n, 11);
  psi2 = frs_ntt_m_find_psi(p2, log_n, 12);
  inv = frs_ntt_m_invmod(p1 % p2, p2);
  /* psi = psi1 + p1 ((psi2 - psi1) p1^-1 mod p2) */
  *psi = psi1 + p1 * frs_ntt_m_mulmod(submod(psi2, psi1 % p2, p2), inv, p2);
  return q;
}

/* transforms */

static int bit_reverse(int k, int bits)
{
  int r = 0;
  for (int b = 0; b < bits; b++)
    r |= ((k >> b) & 1) << (bits - 1 - b);
  return r;
}

/* X_k = sum over i of a_i omega^(ik), natural order in and out */
void frs_ntt_m_cyclic(uint64_t *a, int log_n, uint64_t q, uint64_t omega)
{
  int n = 1 << log_n;

  for (int i = 0; i < n; i++) {
    int j = bit_reverse(i, log_n);
    if (j > i) {
      uint64_t t = a[i];
      a[i] = a[j];
      a[j] = t;
    }
  }
  for (int len = 2; len <= n; len <<= 1) {
    uint64_t w_len = frs_ntt_m_powmod(omega, (uint64_t)(n / len), q);
    int half = len / 2;
    uint64_t *w = (uint64_t *)malloc(sizeof(uint64_t) * half);
    w[0] = 1 % q;
    for (int j = 1; j < half; j++)
      w[j] = frs_ntt_m_mulmod(w[j - 1], w_len, q);
    for (int start = 0; start < n; start += len)
      for (int j = 0; j < half; j++) {
        uint64_t u = a[start + j];
        uint64_t v = frs_ntt_m_mulmod(a[start + j + half], w[j], q);
        a[start + j] = addmod(u, v, q);
        a[start + j + half] = submod(u, v, q);
      }
    free(w);
  }
}

/* a_i psi^i, then the cyclic transform with omega = psi^2 */
void frs_ntt_m_forward(uint64_t *a, int log_n, uint64_t q, uint64_t psi)
{
  int n = 1 << log_n;
  uint64_t weight = 1 % q;
  for (int i = 0; i < n; i++) {
    a[i] = frs_ntt_m_mulmod(a[i], weight, q);
    weight = frs_ntt_m_mulmod(weight, psi, q);
  }
  frs_ntt_m_cyclic(a, log_n, q, frs_ntt_m_mulmod(psi, psi, q));
}

void frs_ntt_m_inverse(uint64_t *a, int log_n, uint64_t q, uint64_t psi)
{
  int n = 1 << log_n;
  uint64_t psi_inv = frs_ntt_m_powmod(psi, 2 * (uint64_t)n - 1, q);
  uint64_t weight = frs_ntt_m_invmod((uint64_t)n % q, q);
  frs_ntt_m_cyclic(a, log_n, q, frs_ntt_m_mulmod(psi_inv, psi_inv, q));
  for (int i = 0; i < n; i++) {
    a[i] = frs_ntt_m_mulmod(a[i], weight, q);
    weight = frs_ntt_m_mulmod(weight, psi_inv, q);
  }
}

/* scratch image after pass 1 of one limb: c[k1, i2] at i2 N1 + k1, d[k1, i2] at k1 N2 + i2 */
void frs_ntt_m_pass1(const uint64_t *src, uint64_t *scr, int inverse, int log_n, uint64_t q,
                     uint64_t psi)
{
  int log_n1 = (log_n + 1) / 2;
  int log_n2 = log_n / 2;
  int n1 = 1 << log_n1;
  int n2 = 1 << log_n2;
  uint64_t n = 1ull << log_n;
  uint64_t psi_inv = frs_ntt_m_powmod(psi, 2 * n - 1, q);
  uint64_t n_inv = frs_ntt_m_invmod(n % q, q);
  uint64_t *column = (uint64_t *)malloc(sizeof(uint64_t) * (n1 > n2 ? n1 : n2));

  if (!inverse) {
    uint64_t root = frs_ntt_m_powmod(psi, (uint64_t)n2, q);
    for (int i2 = 0; i2 < n2; i2++) {
      for (int i1 = 0; i1 < n1; i1++)
        column[i1] = src[n2 * i1 + i2];
      frs_ntt_m_forward(column, log_n1, q, root);
      for (int k1 = 0; k1 < n1; k1++) {
        uint64_t e = ((2 * (uint64_t)k1 + 1) * (uint64_t)i2) % (2 * n);
        scr[(uint64_t)i2 * n1 + k1] = frs_ntt_m_mulmod(column[k1], frs_ntt_m_powmod(psi, e, q), q);
      }
    }
  } else {
    uint64_t root = frs_ntt_m_powmod(psi_inv, 2 * (uint64_t)n1, q);
    for (int k1 = 0; k1 < n1; k1++) {
      for (int k2 = 0; k2 < n2; k2++)
        column[k2] = src[k1 + n1 * k2];
      frs_ntt_m_cyclic(column, log_n2, q, root);
      for (int i2 = 0; i2 < n2; i2++) {
        uint64_t e = ((2 * (uint64_t)k1 + 1) * (uint64_t)i2) % (2 * n);
        uint64_t factor = frs_ntt_m_mulmod(n_inv, frs_ntt_m_powmod(psi_inv, e, q), q);
        scr[(uint64_t)k1 * n2 + i2] = frs_ntt_m_mulmod(column[i2], factor, q);
      }
    }
  }
  free(column);
}

/* memory images */

/* size_kind 0 large primes, 1 small primes, 2 both in turn */
void frs_ntt_m_write_params(uint64_t prm, int l, int log_n, int size_kind, int seed)
{
  uint64_t state = (uint64_t)seed * 0x2545F4914F6CDD1Dull + 7;
  int offset = (int)(next_random(&state) % 8);
  for (int limb = 0; limb < l; limb++) {
    int small = size_kind == 1 || (size_kind == 2 && (limb & 1));
    uint64_t q = small ? frs_ntt_m_small_prime(log_n, limb + offset)
                       : frs_ntt_m_prime(log_n, limb + offset);
    uint64_t psi = frs_ntt_m_find_psi(q, log_n, next_random(&state));
    frs_ntt_mem_wr64(prm + 16 * (uint64_t)limb, q);
    frs_ntt_mem_wr64(prm + 16 * (uint64_t)limb + 8, psi);
  }
}

/* source limbs below their own q, read from the parameter array already in memory */
void frs_ntt_m_fill(uint64_t addr, uint64_t prm, int log_n, int l, int pattern, int seed)
{
  uint64_t n = 1ull << log_n;
  uint64_t state = (uint64_t)seed * 0x9E3779B97F4A7C15ull + 3;
  for (int limb = 0; limb < l; limb++) {
    uint64_t q = frs_ntt_mem_rd64(prm + 16 * (uint64_t)limb);
    if (q < 3 || q >= (1ull << 36))
      q = 3;
    for (uint64_t k = 0; k < n; k++) {
      uint64_t r = next_random(&state);
      uint64_t value;
      switch (pattern) {
      case FRS_NTT_M_PAT_EDGE: {
        uint64_t edge[6] = {0, 1, q - 1, q - 2, (q - 1) / 2, (q + 1) / 2};
        value = (r & 3) ? edge[(r >> 8) % 6] : r % q;
        break;
      }
      case FRS_NTT_M_PAT_ZERO:
        value = 0;
        break;
      case FRS_NTT_M_PAT_MINUS_ONE:
        value = q - 1;
        break;
      case FRS_NTT_M_PAT_IMPULSE:
        value = k == (uint64_t)(seed % (int)n) ? q - 1 : 0;
        break;
      case FRS_NTT_M_PAT_INDEX:
        value = k % q;
        break;
      default:
        value = r % q;
        break;
      }
      frs_ntt_mem_wr64(addr + 8 * (n * (uint64_t)limb + k), value);
    }
  }
}

/* words with high bits set can never be written by the block */
void frs_ntt_m_fill_marker(uint64_t addr, uint64_t words)
{
  for (uint64_t k = 0; k < words; k++)
    frs_ntt_mem_wr64(addr + 8 * k, MARKER | ((addr + 8 * k) & 0xFFFFFFFFFFull));
}

/* jobs */

struct corrupt {
  int limb;
  int word;
  uint64_t value;
};

struct job {
  int log_n_max;
  int inverse;
  int log_n;
  int l;
  int tag;
  uint64_t src, dst, scr, prm;
  int corrupts;
  struct corrupt corrupt[MAX_CORRUPT];
  int ran;
  int status;
  int limb;
  int phase;
  int check;
  uint64_t *dst_words;
  uint64_t *scr_words;
};

static struct job *job_table[MAX_JOBS];

static struct job *get_job(int handle)
{
  if (handle < 0 || handle >= MAX_JOBS || !job_table[handle]) {
    model_fail("bad job handle");
    return NULL;
  }
  return job_table[handle];
}

int frs_ntt_m_job_new(int log_n_max)
{
  for (int h = 0; h < MAX_JOBS; h++)
    if (!job_table[h]) {
      job_table[h] = (struct job *)calloc(1, sizeof(struct job));
      job_table[h]->log_n_max = log_n_max;
      return h;
    }
  model_fail("out of job handles");
  return -1;
}

void frs_ntt_m_job_free(int handle)
{
  struct job *j = get_job(handle);
  if (!j)
    return;
  free(j->dst_words);
  free(j->scr_words);
  free(j);
  job_table[handle] = NULL;
}

void frs_ntt_m_job_set(int handle, int inverse, int log_n, int l, int tag, uint64_t src,
                       uint64_t dst, uint64_t scr, uint64_t prm)
{
  struct job *j = get_job(handle);
  if (!j)
    return;
  j->inverse = inverse;
  j->log_n = log_n;
  j->l = l;
  j->tag = tag;
  j->src = src;
  j->dst = dst;
  j->scr = scr;
  j->prm = prm;
  j->corrupts = 0;
  j->ran = 0;
}

static int overlap(uint64_t a, uint64_t a_bytes, uint64_t b, uint64_t b_bytes)
{
  return a < b + b_bytes && b < a + a_bytes;
}

/* 1 when the descriptor breaks a rule of Jobs */
int frs_ntt_m_job_validate(int handle)
{
  struct job *j = get_job(handle);
  uint64_t n, limb_bytes, base[4], bytes[4];

  if (!j)
    return 1;
  if (j->log_n < FRS_NTT_M_LOG_N_MIN || j->log_n > j->log_n_max)
    return 1;
  if (j->l < 1 || j->l > FRS_NTT_M_L_MAX)
    return 1;
  if ((j->src | j->dst | j->scr) & 0xFFF || j->prm & 0x1F)
    return 1;
  n = 1ull << j->log_n;
  limb_bytes = 8 * n;
  base[0] = j->src;
  bytes[0] = limb_bytes * (uint64_t)j->l;
  base[1] = j->dst;
  bytes[1] = limb_bytes * (uint64_t)j->l;
  base[2] = j->scr;
  bytes[2] = limb_bytes;
  base[3] = j->prm;
  bytes[3] = 16 * (uint64_t)j->l;
  for (int a = 0; a < 4; a++)
    if (base[a] + bytes[a] > AREA_TOP)
      return 1;
  for (int a = 0; a < 4; a++)
    for (int b = a + 1; b < 4; b++) {
      if (a == 0 && b == 1 && j->src == j->dst)
        continue;
      if (overlap(base[a], bytes[a], base[b], bytes[b]))
        return 1;
    }
  return 0;
}

void frs_ntt_m_job_corrupt_scratch(int handle, int limb, int word, uint64_t value)
{
  struct job *j = get_job(handle);
  if (!j || j->corrupts >= MAX_CORRUPT)
    return;
  j->corrupt[j->corrupts].limb = limb;
  j->corrupt[j->corrupts].word = word;
  j->corrupt[j->corrupts].value = value;
  j->corrupts++;
}

static int param_check(uint64_t q, uint64_t psi, int log_n)
{
  uint64_t n = 1ull << log_n;
  if (q < 3 || q >= (1ull << 36))
    return 1;
  if (!(q & 1))
    return 2;
  if (q % (2 * n) != 1)
    return 3;
  if (psi <= 1 || psi >= q)
    return 4;
  if (frs_ntt_m_powmod(psi, n, q) != q - 1)
    return 5;
  return 0;
}

static void set_result(struct job *j, int status, int limb, int phase, int check)
{
  j->status = status;
  j->limb = limb;
  j->phase = phase;
  j->check = check;
}

/* Expected completion and images. The source is read from memory now, or is
   the expected destination of source_job when it is not negative. */
int frs_ntt_m_job_run(int handle, int source_job)
{
  struct job *j = get_job(handle);
  struct job *from = NULL;
  uint64_t n, *q, *psi, *limb_words, *scratch;
  int range_found = 0;

  if (!j)
    return -1;
  if (source_job >= 0) {
    from = get_job(source_job);
    if (!from || !from->dst_words) {
      model_fail("chained job has no expected destination");
      return -1;
    }
  }
  free(j->dst_words);
  free(j->scr_words);
  j->dst_words = NULL;
  j->scr_words = NULL;
  j->ran = 1;
  set_result(j, FRS_NTT_M_OK, 0, 0, 0);

  if (frs_ntt_m_job_validate(handle)) {
    set_result(j, FRS_NTT_M_BAD_JOB, 0, 0, 0);
    return j->status;
  }

  /* check phase */
  q = (uint64_t *)malloc(sizeof(uint64_t) * j->l);
  psi = (uint64_t *)malloc(sizeof(uint64_t) * j->l);
  for (int limb = 0; limb < j->l; limb++) {
    q[limb] = frs_ntt_mem_rd64(j->prm + 16 * (uint64_t)limb);
    psi[limb] = frs_ntt_mem_rd64(j->prm + 16 * (uint64_t)limb + 8);
  }
  for (int limb = 0; limb < j->l; limb++) {
    int check = param_check(q[limb], psi[limb], j->log_n);
    if (check) {
      set_result(j, FRS_NTT_M_PARAM, limb, 0, check);
      free(q);
      free(psi);
      return j->status;
    }
  }

  /* every limb, with the first out-of-range word in read order */
  n = 1ull << j->log_n;
  j->dst_words = (uint64_t *)malloc(sizeof(uint64_t) * n * j->l);
  j->scr_words = (uint64_t *)malloc(sizeof(uint64_t) * n);
  limb_words = (uint64_t *)malloc(sizeof(uint64_t) * n);
  scratch = (uint64_t *)malloc(sizeof(uint64_t) * n);
  for (int limb = 0; limb < j->l; limb++) {
    uint64_t *out = j->dst_words + n * limb;
    for (uint64_t k = 0; k < n; k++) {
      uint64_t word = from ? from->dst_words[n * limb + k]
                           : frs_ntt_mem_rd64(j->src + 8 * (n * limb + k));
      if (!range_found && word >= q[limb]) {
        range_found = 1;
        set_result(j, FRS_NTT_M_INPUT_RANGE, limb, 1, 0);
      }
      limb_words[k] = word % q[limb];
    }
    frs_ntt_m_pass1(limb_words, scratch, j->inverse, j->log_n, q[limb], psi[limb]);
    for (int c = 0; c < j->corrupts; c++)
      if (j->corrupt[c].limb == limb && (uint64_t)j->corrupt[c].word < n)
        scratch[j->corrupt[c].word] = j->corrupt[c].value;
    for (uint64_t k = 0; k < n && !range_found; k++)
      if (scratch[k] >= q[limb]) {
        range_found = 1;
        set_result(j, FRS_NTT_M_INPUT_RANGE, limb, 2, 0);
      }
    if (limb == j->l - 1)
      memcpy(j->scr_words, scratch, sizeof(uint64_t) * n);
    memcpy(out, limb_words, sizeof(uint64_t) * n);
    if (j->inverse)
      frs_ntt_m_inverse(out, j->log_n, q[limb], psi[limb]);
    else
      frs_ntt_m_forward(out, j->log_n, q[limb], psi[limb]);
  }
  free(limb_words);
  free(scratch);
  free(q);
  free(psi);
  return j->status;
}

int frs_ntt_m_job_status(int handle)
{
  struct job *j = get_job(handle);
  return j ? j->status : -1;
}

int frs_ntt_m_job_limb(int handle)
{
  struct job *j = get_job(handle);
  return j ? j->limb : -1;
}

int frs_ntt_m_job_phase(int handle)
{
  struct job *j = get_job(handle);
  return j ? j->phase : -1;
}

int frs_ntt_m_job_check(int handle)
{
  struct job *j = get_job(handle);
  return j ? j->check : -1;
}

uint64_t frs_ntt_m_job_dst_word(int handle, int limb, int k)
{
  struct job *j = get_job(handle);
  if (!j || !j->dst_words || limb < 0 || limb >= j->l || k < 0 || k >= (1 << j->log_n))
    return ~0ull;
  return j->dst_words[((uint64_t)1 << j->log_n) * limb + k];
}

uint64_t frs_ntt_m_job_scr_word(int handle, int k)
{
  struct job *j = get_job(handle);
  if (!j || !j->scr_words || k < 0 || k >= (1 << j->log_n))
    return ~0ull;
  return j->scr_words[k];
}

/* Destination against the model, returns the number of wrong words. Partial:
   limbs below `limbs` may hold written words, which must be right, and every
   other word must still hold its marker. */
int frs_ntt_m_job_check_dst(int handle, int partial, int limbs, int reports)
{
  struct job *j = get_job(handle);
  uint64_t n;
  int bad = 0;

  if (!j || !j->ran)
    return -1;
  n = 1ull << j->log_n;
  for (int limb = 0; limb < j->l; limb++)
    for (uint64_t k = 0; k < n; k++) {
      uint64_t addr = j->dst + 8 * (n * limb + k);
      uint64_t got = frs_ntt_mem_rd64(addr);
      uint64_t want;
      int wrong;
      if (!partial) {
        want = j->dst_words ? j->dst_words[n * limb + k] : ~0ull;
        wrong = got != want;
      } else if (got >> 36) {
        want = got;
        wrong = 0;
      } else {
        want = (limb < limbs && j->dst_words) ? j->dst_words[n * limb + k] : MARKER;
        wrong = got != want;
      }
      if (wrong) {
        if (bad < reports)
          printf("  destination limb %d word %llu at %010llx: got %09llx, expected %09llx\n", limb,
                 (unsigned long long)k, (unsigned long long)addr, (unsigned long long)got,
                 (unsigned long long)want);
        bad++;
      }
    }
  fflush(stdout);
  return bad;
}

int frs_ntt_m_job_check_scr(int handle, int reports)
{
  struct job *j = get_job(handle);
  uint64_t n;
  int bad = 0;

  if (!j || !j->scr_words)
    return -1;
  n = 1ull << j->log_n;
  for (uint64_t k = 0; k < n; k++) {
    uint64_t addr = j->scr + 8 * k;
    uint64_t got = frs_ntt_mem_rd64(addr);
    if (got != j->scr_words[k]) {
      if (bad < reports)
        printf("  scratch word %llu at %010llx: got %09llx, expected %09llx\n",
               (unsigned long long)k, (unsigned long long)addr, (unsigned long long)got,
               (unsigned long long)j->scr_words[k]);
      bad++;
    }
  }
  fflush(stdout);
  return bad;
}

/* limb and phase of a source read or destination write, -1 elsewhere */
int frs_ntt_m_job_locate(int handle, uint64_t addr, int is_write, int *phase)
{
  struct job *j = get_job(handle);
  uint64_t limb_bytes;

  *phase = 0;
  if (!j)
    return -1;
  limb_bytes = 8ull << j->log_n;
  if (!is_write && addr >= j->prm && addr < j->prm + 16 * (uint64_t)j->l)
    return 0;
  if (!is_write && addr >= j->src && addr < j->src + limb_bytes * j->l) {
    *phase = 1;
    return (int)((addr - j->src) / limb_bytes);
  }
  if (is_write && addr >= j->dst && addr < j->dst + limb_bytes * j->l) {
    *phase = 2;
    return (int)((addr - j->dst) / limb_bytes);
  }
  return -1;
}

#ifdef __cplusplus
}
#endif
