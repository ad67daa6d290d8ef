#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "frs_ks_model.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef unsigned __int128 u128;

#define MAX_JOBS 256
#define MAX_CORRUPT 16
#define MAX_LIMBS (FRS_KS_M_L_TOP + FRS_KS_M_K_TOP)
#define PRIME_CACHE 96
#define MARKER 0xDEAD000000000000ull
#define KEY_MARKER 0xBAD0000000000000ull
#define AREA_TOP (1ull << 40)
#define RES_TOP (1ull << 36)

static void model_fail(const char *what)
{
  fprintf(stderr, "frs_ks_model: %s\n", what);
  fflush(stderr);
}

static void *checked_alloc(size_t bytes)
{
  void *p = calloc(1, bytes ? bytes : 1);
  if (!p) {
    model_fail("out of memory");
    exit(2);
  }
  return p;
}

/* splitmix64, so images are the same on every host */
static uint64_t next_random(uint64_t *state)
{
  uint64_t z = (*state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

/* arithmetic, every product and sum in 128 bits */

uint64_t frs_ks_m_mulmod(uint64_t a, uint64_t b, uint64_t q)
{
  return (uint64_t)(((u128)a * b) % q);
}

static uint64_t addmod(uint64_t a, uint64_t b, uint64_t q)
{
  return (uint64_t)(((u128)a + b) % q);
}

static uint64_t submod(uint64_t a, uint64_t b, uint64_t q)
{
  return (uint64_t)(((u128)a + q - b % q) % q);
}

uint64_t frs_ks_m_powmod(uint64_t a, uint64_t e, uint64_t q)
{
  uint64_t result = 1 % q;
  a %= q;
  while (e) {
    if (e & 1)
      result = frs_ks_m_mulmod(result, a, q);
    a = frs_ks_m_mulmod(a, a, q);
    e >>= 1;
  }
  return result;
}

/* extended Euclid; 0 when a has no inverse */
uint64_t frs_ks_m_invmod(uint64_t a, uint64_t q)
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
int frs_ks_m_is_prime(uint64_t n)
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
    uint64_t x = frs_ks_m_powmod(bases[i], d, n);
    int composite = 1;
    if (x == 1 || x == n - 1)
      continue;
    for (int r = 1; r < s; r++) {
      x = frs_ks_m_mulmod(x, x, n);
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

static uint64_t large_cache[FRS_KS_M_LOG_N_TOP + 2][PRIME_CACHE];
static uint64_t small_cache[FRS_KS_M_LOG_N_TOP + 2][PRIME_CACHE];

/* index-th largest prime below 2^36 that is 1 mod 2N */
uint64_t frs_ks_m_prime(int log_n, int index)
{
  uint64_t step, q;
  int found = 0;

  if (log_n < 1 || log_n > FRS_KS_M_LOG_N_TOP + 1 || index < 0 || index >= PRIME_CACHE)
    return 0;
  if (large_cache[log_n][index])
    return large_cache[log_n][index];
  step = 1ull << (log_n + 1);
  for (q = RES_TOP - step + 1; q > step && found < PRIME_CACHE; q -= step)
    if (frs_ks_m_is_prime(q))
      large_cache[log_n][found++] = q;
  return large_cache[log_n][index];
}

/* index-th smallest prime that is 1 mod 2N */
uint64_t frs_ks_m_small_prime(int log_n, int index)
{
  uint64_t step, q;
  int found = 0;

  if (log_n < 1 || log_n > FRS_KS_M_LOG_N_TOP + 1 || index < 0 || index >= PRIME_CACHE)
    return 0;
  if (small_cache[log_n][index])
    return small_cache[log_n][index];
  step = 1ull << (log_n + 1);
  for (q = step + 1; q < RES_TOP && found < PRIME_CACHE; q += step)
    if (frs_ks_m_is_prime(q))
      small_cache[log_n][found++] = q;
  return small_cache[log_n][index];
}

/* a root with psi^N = -1, for prime q */
uint64_t frs_ks_m_find_psi(uint64_t q, int log_n, uint64_t seed)
{
  uint64_t n = 1ull << log_n;
  uint64_t state = seed;
  if (q < 5 || (q - 1) % (2 * n))
    return 0;
  for (int tries = 0; tries < 1000; tries++) {
    uint64_t g = 2 + next_random(&state) % (q - 3);
    uint64_t psi = frs_ks_m_powmod(g, (q - 1) / (2 * n), q);
    if (frs_ks_m_powmod(psi, n, q) == q - 1)
      return psi;
  }
  return 0;
}

/* q = p1 p2 below 2^36, both factors 1 mod 2N, psi joined by the CRT; 0 if none fits */
uint64_t frs_ks_m_composite(int log_n, int index, uint64_t *psi)
{
  int seen = 0;
  for (int a = 0; a < PRIME_CACHE; a++) {
    uint64_t p1 = frs_ks_m_small_prime(log_n, a);
    if (!p1 || (u128)p1 * p1 >= RES_TOP)
      break;
    for (int b = a + 1; b < PRIME_CACHE; b++) {
      uint64_t p2 = frs_ks_m_small_prime(log_n, b);
      uint64_t psi1, psi2, inv;
      if (!p2 || (u128)p1 * p2 >= RES_TOP)
        break;
      if (seen++ < index)
        continue;
      psi1 = frs_ks_m_find_psi(p1, log_n, 11 + (uint64_t)index);
      psi2 = frs_ks_m_find_psi(p2, log_n, 12 + (uint64_t)index);
      inv = frs_ks_m_invmod(p1 % p2, p2);
      *psi = psi1 + p1 * frs_ks_m_mulmod(submod(psi2, psi1 % p2, p2), inv, p2);
      return p1 * p2;
    }
  }
  *psi = 0;
  return 0;
}

uint64_t frs_ks_m_brv(uint64_t k, int bits)
{
  uint64_t r = 0;
  for (int b = 0; b < bits; b++)
    r |= ((k >> b) & 1) << (bits - 1 - b);
  return r;
}

/* transforms */

/* X_m = sum over n of a_n omega^(mn), natural order in and out */
static void cyclic(uint64_t *a, int log_n, uint64_t q, uint64_t omega)
{
  uint64_t n = 1ull << log_n;
  uint64_t *w = (uint64_t *)checked_alloc(sizeof(uint64_t) * (n / 2 + 1));

  for (uint64_t i = 0; i < n; i++) {
    uint64_t j = frs_ks_m_brv(i, log_n);
    if (j > i) {
      uint64_t t = a[i];
      a[i] = a[j];
      a[j] = t;
    }
  }
  for (uint64_t len = 2; len <= n; len <<= 1) {
    uint64_t w_len = frs_ks_m_powmod(omega, n / len, q);
    uint64_t half = len / 2;
    w[0] = 1 % q;
    for (uint64_t j = 1; j < half; j++)
      w[j] = frs_ks_m_mulmod(w[j - 1], w_len, q);
    for (uint64_t start = 0; start < n; start += len)
      for (uint64_t j = 0; j < half; j++) {
        uint64_t u = a[start + j];
        uint64_t v = frs_ks_m_mulmod(a[start + j + half], w[j], q);
        a[start + j] = addmod(u, v, q);
        a[start + j + half] = submod(u, v, q);
      }
  }
  free(w);
}

/* Weighted by psi^n and transformed with omega = psi^2, X_m is the sum of a_n
   psi^((2m + 1) n), which is word k of the result for m = brv(k). */
void frs_ks_m_ntt(uint64_t *a, int log_n, uint64_t q, uint64_t psi)
{
  uint64_t n = 1ull << log_n;
  uint64_t weight = 1 % q;
  uint64_t *x = (uint64_t *)checked_alloc(sizeof(uint64_t) * n);

  for (uint64_t i = 0; i < n; i++) {
    x[i] = frs_ks_m_mulmod(a[i], weight, q);
    weight = frs_ks_m_mulmod(weight, psi, q);
  }
  cyclic(x, log_n, q, frs_ks_m_mulmod(psi, psi, q));
  for (uint64_t k = 0; k < n; k++)
    a[k] = x[frs_ks_m_brv(k, log_n)];
  free(x);
}

void frs_ks_m_intt(uint64_t *a, int log_n, uint64_t q, uint64_t psi)
{
  uint64_t n = 1ull << log_n;
  uint64_t psi_inv = frs_ks_m_powmod(psi, 2 * n - 1, q);
  uint64_t weight = frs_ks_m_invmod(n % q, q);
  uint64_t *x = (uint64_t *)checked_alloc(sizeof(uint64_t) * n);

  for (uint64_t m = 0; m < n; m++)
    x[m] = a[frs_ks_m_brv(m, log_n)];
  cyclic(x, log_n, q, frs_ks_m_mulmod(psi_inv, psi_inv, q));
  for (uint64_t i = 0; i < n; i++) {
    a[i] = frs_ks_m_mulmod(x[i], weight, q);
    weight = frs_ks_m_mulmod(weight, psi_inv, q);
  }
  free(x);
}

/* the defining sum, for small sizes */
void frs_ks_m_ntt_direct(const uint64_t *a, uint64_t *out, int log_n, uint64_t q, uint64_t psi)
{
  uint64_t n = 1ull << log_n;
  for (uint64_t k = 0; k < n; k++) {
    uint64_t root = frs_ks_m_powmod(psi, 2 * frs_ks_m_brv(k, log_n) + 1, q);
    uint64_t power = 1 % q;
    u128 sum = 0;
    for (uint64_t j = 0; j < n; j++) {
      sum += (u128)a[j] * power;
      if (j % 1024 == 1023)
        sum %= q;
      power = frs_ks_m_mulmod(power, root, q);
    }
    out[k] = (uint64_t)(sum % q);
  }
}

/* job geometry */

int frs_ks_m_dnum(int l, int alpha)
{
  if (l < 1 || alpha < 1)
    return 0;
  return (l + alpha - 1) / alpha;
}

int frs_ks_m_scr_limbs(int l, int k, int alpha)
{
  int dnum = frs_ks_m_dnum(l, alpha);
  return dnum * (l + k) + 2 * k + 2 * l;
}

uint64_t frs_ks_m_area_bytes(int log_n, int l, int kl, int k, int alpha, int area)
{
  uint64_t n = 1ull << log_n;
  uint64_t dnum = (uint64_t)frs_ks_m_dnum(l, alpha);
  switch (area) {
  case FRS_KS_M_AREA_PARAM:
    return 16 * (uint64_t)(kl + k);
  case FRS_KS_M_AREA_INPUT:
    return 8 * n * (uint64_t)l;
  case FRS_KS_M_AREA_KEY:
    return 16 * n * dnum * (uint64_t)(kl + k);
  case FRS_KS_M_AREA_SCRATCH:
    return 8 * n * (dnum * (uint64_t)(l + k) + 2 * (uint64_t)k + 2 * (uint64_t)l);
  case FRS_KS_M_AREA_OUTPUT:
    return 16 * n * (uint64_t)l;
  default:
    return 0;
  }
}

/* Kind of a scratch limb: Y with target i, E of digit j with target p_k or
   q_t, W of part c with target k, Z of part c with target i. */
int frs_ks_m_scr_kind(int l, int k, int alpha, int limb, int *digit, int *target)
{
  int dnum = frs_ks_m_dnum(l, alpha);
  int m = l + k - alpha;
  int e_end = dnum * (l + k);

  *digit = 0;
  *target = 0;
  if (limb < 0 || dnum == 0)
    return -1;
  if (limb < l) {
    *digit = limb / alpha;
    *target = limb;
    return FRS_KS_M_SCR_Y;
  }
  if (limb < e_end) {
    int j = (limb - l) / m;
    int r;
    int lo, cnt;
    if (j > dnum - 1)
      j = dnum - 1;
    r = limb - l - j * m;
    *digit = j;
    if (r < k) {
      *target = r;
      return FRS_KS_M_SCR_EP;
    }
    lo = j * alpha;
    cnt = l - lo < alpha ? l - lo : alpha;
    r -= k;
    *target = r < lo ? r : r + cnt;
    return FRS_KS_M_SCR_EQ;
  }
  if (limb < e_end + 2 * k) {
    *digit = (limb - e_end) / k;
    *target = (limb - e_end) % k;
    return FRS_KS_M_SCR_W;
  }
  if (limb < e_end + 2 * k + 2 * l) {
    *digit = (limb - e_end - 2 * k) / l;
    *target = (limb - e_end - 2 * k) % l;
    return FRS_KS_M_SCR_Z;
  }
  return -1;
}

/* scratch limb of a datum; part_or_digit is the digit for Y and E, the part for W and Z */
int frs_ks_m_scr_limb(int l, int k, int alpha, int kind, int part_or_digit, int target)
{
  int dnum = frs_ks_m_dnum(l, alpha);
  int m = l + k - alpha;
  int j = part_or_digit;
  int lo = j * alpha;
  int cnt = l - lo < alpha ? l - lo : alpha;

  switch (kind) {
  case FRS_KS_M_SCR_Y:
    return target;
  case FRS_KS_M_SCR_EP:
    return l + j * m + target;
  case FRS_KS_M_SCR_EQ:
    return l + j * m + k + (target < lo ? target : target - cnt);
  case FRS_KS_M_SCR_W:
    return dnum * (l + k) + part_or_digit * k + target;
  case FRS_KS_M_SCR_Z:
    return dnum * (l + k) + 2 * k + part_or_digit * l + target;
  default:
    return -1;
  }
}

/* memory images */

void frs_ks_m_mem_write(uint64_t addr, const uint64_t *words, uint64_t count)
{
  for (uint64_t i = 0; i < count; i++)
    frs_ks_mem_wr64(addr + 8 * i, words[i]);
}

void frs_ks_m_mem_read(uint64_t addr, uint64_t *words, uint64_t count)
{
  for (uint64_t i = 0; i < count; i++)
    words[i] = frs_ks_mem_rd64(addr + 8 * i);
}

/* words with bits above 35 set, which the block never writes */
uint64_t frs_ks_m_marker(uint64_t addr)
{
  return MARKER | (addr & 0xFFFFFFFFFFull);
}

void frs_ks_m_fill_marker(uint64_t addr, uint64_t words)
{
  for (uint64_t k = 0; k < words; k++)
    frs_ks_mem_wr64(addr + 8 * k, frs_ks_m_marker(addr + 8 * k));
}

/* KL + K entries: Q limbs first, then P limbs, all distinct */
void frs_ks_m_write_params(uint64_t prm, int kl, int k, int log_n, int kind, int seed)
{
  uint64_t state = (uint64_t)seed * 0x2545F4914F6CDD1Dull + 7;
  int offset = (int)(next_random(&state) % 16);
  for (int e = 0; e < kl + k; e++) {
    int small = kind == FRS_KS_M_Q_SMALL || (kind == FRS_KS_M_Q_MIXED && (e & 1));
    uint64_t q = small ? frs_ks_m_small_prime(log_n, e + offset)
                       : frs_ks_m_prime(log_n, e + offset);
    uint64_t psi = frs_ks_m_find_psi(q, log_n, next_random(&state));
    frs_ks_mem_wr64(prm + 16 * (uint64_t)e, q);
    frs_ks_mem_wr64(prm + 16 * (uint64_t)e + 8, psi);
  }
}

static uint64_t pattern_value(int pattern, uint64_t q, uint64_t r)
{
  switch (pattern) {
  case FRS_KS_M_PAT_MINUS_ONE:
    return q - 1;
  case FRS_KS_M_PAT_EDGE: {
    uint64_t edge[6] = {0, 1, q - 1, q - 2, (q - 1) / 2, (q + 1) / 2};
    return (r & 3) ? edge[(r >> 8) % 6] : r % q;
  }
  case FRS_KS_M_PAT_ZERO:
    return 0;
  case FRS_KS_M_PAT_SMALL:
    return (r >> 7) % 5;
  default:
    return r % q;
  }
}

static uint64_t safe_modulus(uint64_t q)
{
  return q < 3 || q >= RES_TOP ? 3 : q;
}

/* d_i below q_i, with the moduli read from the parameter array in memory */
void frs_ks_m_fill_input(uint64_t in, uint64_t prm, int log_n, int l, int pattern, int seed)
{
  uint64_t n = 1ull << log_n;
  uint64_t state = (uint64_t)seed * 0x9E3779B97F4A7C15ull + 3;
  uint64_t *limb = (uint64_t *)checked_alloc(sizeof(uint64_t) * n);
  for (int i = 0; i < l; i++) {
    uint64_t q = safe_modulus(frs_ks_mem_rd64(prm + 16 * (uint64_t)i));
    for (uint64_t w = 0; w < n; w++)
      limb[w] = pattern_value(pattern, q, next_random(&state));
    frs_ks_m_mem_write(in + 8 * n * (uint64_t)i, limb, n);
  }
  free(limb);
}

/* Every key limb that a job of L limbs reads, below its modulus. Limbs of Q
   limbs at or above L must not be read, so they hold values out of range. */
void frs_ks_m_fill_key(uint64_t key, uint64_t prm, int log_n, int l, int kl, int k, int alpha,
                       int pattern, int seed)
{
  uint64_t n = 1ull << log_n;
  uint64_t state = (uint64_t)seed * 0xD1B54A32D192ED03ull + 5;
  int dnum = frs_ks_m_dnum(l, alpha);
  uint64_t *limb = (uint64_t *)checked_alloc(sizeof(uint64_t) * n);
  for (int j = 0; j < dnum; j++)
    for (int c = 0; c < 2; c++)
      for (int t = 0; t < kl + k; t++) {
        uint64_t number = (uint64_t)(2 * j + c) * (uint64_t)(kl + k) + (uint64_t)t;
        uint64_t base = key + 8 * n * number;
        uint64_t q = safe_modulus(frs_ks_mem_rd64(prm + 16 * (uint64_t)t));
        for (uint64_t w = 0; w < n; w++)
          limb[w] = t >= l && t < kl ? KEY_MARKER | ((base + 8 * w) & 0xFFFFFFFFFFull)
                                     : pattern_value(pattern, q, next_random(&state));
        frs_ks_m_mem_write(base, limb, n);
      }
  free(limb);
}

/* jobs */

struct corrupt {
  int limb;
  int word;
  uint64_t value;
};

struct job {
  int log_n_max, l_max, k_max;
  int log_n, l, kl, k, alpha, tag;
  uint64_t in, key, prm, scr, out;
  int corrupts;
  struct corrupt corrupt[MAX_CORRUPT];
  int ran;
  int status, limb, step, check, area;
  int dnum, scr_limbs;
  uint64_t n;
  uint64_t modulus[MAX_LIMBS];
  uint64_t psi[MAX_LIMBS];
  uint64_t *out_words;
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

int frs_ks_m_job_new(int log_n_max, int l_max, int k_max)
{
  for (int h = 0; h < MAX_JOBS; h++)
    if (!job_table[h]) {
      job_table[h] = (struct job *)checked_alloc(sizeof(struct job));
      job_table[h]->log_n_max = log_n_max;
      job_table[h]->l_max = l_max;
      job_table[h]->k_max = k_max;
      return h;
    }
  model_fail("out of job handles");
  return -1;
}

static void drop_images(struct job *j)
{
  free(j->out_words);
  free(j->scr_words);
  j->out_words = NULL;
  j->scr_words = NULL;
}

void frs_ks_m_job_free(int handle)
{
  struct job *j = get_job(handle);
  if (!j)
    return;
  drop_images(j);
  free(j);
  job_table[handle] = NULL;
}

void frs_ks_m_job_set(int handle, int log_n, int l, int kl, int k, int alpha, int tag, uint64_t in,
                      uint64_t key, uint64_t prm, uint64_t scr, uint64_t out)
{
  struct job *j = get_job(handle);
  if (!j)
    return;
  j->log_n = log_n;
  j->l = l;
  j->kl = kl;
  j->k = k;
  j->alpha = alpha;
  j->tag = tag;
  j->in = in;
  j->key = key;
  j->prm = prm;
  j->scr = scr;
  j->out = out;
  j->corrupts = 0;
  j->ran = 0;
}

static int overlap(uint64_t a, uint64_t a_bytes, uint64_t b, uint64_t b_bytes)
{
  return a < b + b_bytes && b < a + a_bytes;
}

/* 1 when the descriptor breaks a rule of Jobs */
int frs_ks_m_job_validate(int handle)
{
  struct job *j = get_job(handle);
  uint64_t base[5], bytes[5];

  if (!j)
    return 1;
  if (j->log_n < FRS_KS_M_LOG_N_MIN || j->log_n > j->log_n_max)
    return 1;
  if (j->l < 1 || j->kl < j->l || j->kl > j->l_max)
    return 1;
  if (j->k < 1 || j->k > j->k_max || j->alpha < 1 || j->alpha > j->k)
    return 1;
  if ((j->in | j->key | j->scr | j->out) & 0xFFF || j->prm & 0x1F)
    return 1;
  base[FRS_KS_M_AREA_PARAM] = j->prm;
  base[FRS_KS_M_AREA_INPUT] = j->in;
  base[FRS_KS_M_AREA_KEY] = j->key;
  base[FRS_KS_M_AREA_SCRATCH] = j->scr;
  base[FRS_KS_M_AREA_OUTPUT] = j->out;
  for (int a = 0; a < 5; a++) {
    bytes[a] = frs_ks_m_area_bytes(j->log_n, j->l, j->kl, j->k, j->alpha, a);
    if (base[a] >= AREA_TOP || base[a] + bytes[a] > AREA_TOP)
      return 1;
  }
  for (int a = 0; a < 5; a++)
    for (int b = a + 1; b < 5; b++)
      if (overlap(base[a], bytes[a], base[b], bytes[b]))
        return 1;
  return 0;
}

void frs_ks_m_job_corrupt_scratch(int handle, int limb, int word, uint64_t value)
{
  struct job *j = get_job(handle);
  if (!j || j->corrupts >= MAX_CORRUPT)
    return;
  j->corrupt[j->corrupts].limb = limb;
  j->corrupt[j->corrupts].word = word;
  j->corrupt[j->corrupts].value = value;
  j->corrupts++;
}

static void set_result(struct job *j, int status, int limb, int step, int check, int area)
{
  j->status = status;
  j->limb = limb;
  j->step = step;
  j->check = check;
  j->area = area;
}

static int entry_check(uint64_t q, uint64_t psi, int log_n)
{
  uint64_t n = 1ull << log_n;
  if (q < 3 || q >= RES_TOP)
    return FRS_KS_M_CHK_Q_RANGE;
  if (!(q & 1))
    return FRS_KS_M_CHK_Q_EVEN;
  if (q % (2 * n) != 1)
    return FRS_KS_M_CHK_Q_MOD;
  if (psi <= 1 || psi >= q)
    return FRS_KS_M_CHK_PSI_RANGE;
  if (frs_ks_m_powmod(psi, n, q) != q - 1)
    return FRS_KS_M_CHK_PSI_ORDER;
  return 0;
}

/* the multiply-back check of an inverse taken as x^(q-2) */
static int fermat_fails(uint64_t x, uint64_t q)
{
  return frs_ks_m_mulmod(frs_ks_m_powmod(x, q - 2, q), x, q) != 1 % q;
}

/* Internal limb index: Q limbs 0 to L-1, then P limbs L to L+K-1. */
struct ctx {
  struct job *j;
  int log_n, l, k, kl, alpha, dnum;
  uint64_t n;
  uint64_t mod[MAX_LIMBS];
  uint64_t psi[MAX_LIMBS];
  int entry[MAX_LIMBS];
  const uint64_t *source;
  int failed;
};

static int digit_lo(const struct ctx *c, int j)
{
  return j * c->alpha;
}

static int digit_cnt(const struct ctx *c, int j)
{
  int rest = c->l - j * c->alpha;
  return rest < c->alpha ? rest : c->alpha;
}

/* D-hat of Q limb i in digit j, modulo any modulus */
static uint64_t d_hat(const struct ctx *c, int j, int i, uint64_t t)
{
  uint64_t v = 1 % t;
  for (int s = digit_lo(c, j); s < digit_lo(c, j) + digit_cnt(c, j); s++)
    if (s != i)
      v = frs_ks_m_mulmod(v, c->mod[s] % t, t);
  return v;
}

static uint64_t p_hat(const struct ctx *c, int kk, uint64_t t)
{
  uint64_t v = 1 % t;
  for (int s = 0; s < c->k; s++)
    if (s != kk)
      v = frs_ks_m_mulmod(v, c->mod[c->l + s] % t, t);
  return v;
}

static uint64_t p_all(const struct ctx *c, uint64_t t)
{
  uint64_t v = 1 % t;
  for (int s = 0; s < c->k; s++)
    v = frs_ks_m_mulmod(v, c->mod[c->l + s] % t, t);
  return v;
}

/* one limb read by the block, with its range check; the first failure is kept */
static void read_checked(struct ctx *c, uint64_t addr, uint64_t *dst, uint64_t modulus, int area,
                         int limb, int step)
{
  uint64_t n = c->n;
  if (area == FRS_KS_M_AREA_INPUT && c->source)
    memcpy(dst, c->source + n * (uint64_t)limb, sizeof(uint64_t) * n);
  else
    frs_ks_m_mem_read(addr, dst, n);
  if (area == FRS_KS_M_AREA_SCRATCH)
    for (int e = 0; e < c->j->corrupts; e++)
      if (c->j->corrupt[e].limb == limb && (uint64_t)c->j->corrupt[e].word < n)
        dst[c->j->corrupt[e].word] = c->j->corrupt[e].value;
  for (uint64_t w = 0; w < n && !c->failed; w++)
    if (dst[w] >= modulus) {
      c->failed = 1;
      set_result(c->j, FRS_KS_M_INPUT_RANGE, limb, step, 0, area);
    }
}

/* a scratch limb as the block writes it */
static void scratch_write(struct ctx *c, int limb, const uint64_t *data)
{
  uint64_t *image = c->j->scr_words + c->n * (uint64_t)limb;
  if (image != data)
    memcpy(image, data, sizeof(uint64_t) * c->n);
}

/* a scratch limb as the block reads it back, with the words changed in memory */
static void scratch_read(struct ctx *c, int limb, uint64_t *back, uint64_t modulus, int step)
{
  memcpy(back, c->j->scr_words + c->n * (uint64_t)limb, sizeof(uint64_t) * c->n);
  for (int e = 0; e < c->j->corrupts; e++)
    if (c->j->corrupt[e].limb == limb && (uint64_t)c->j->corrupt[e].word < c->n)
      back[c->j->corrupt[e].word] = c->j->corrupt[e].value;
  for (uint64_t w = 0; w < c->n && !c->failed; w++)
    if (back[w] >= modulus) {
      c->failed = 1;
      set_result(c->j, FRS_KS_M_INPUT_RANGE, limb, step, 0, FRS_KS_M_AREA_SCRATCH);
    }
}

static uint64_t key_limb_number(const struct ctx *c, int j, int part, int t)
{
  int offset = t < c->l ? t : c->kl + (t - c->l);
  return (uint64_t)(2 * j + part) * (uint64_t)(c->kl + c->k) + (uint64_t)offset;
}

/* Conversion sums: 128-bit sums of raw products, reduced once at the end. */
static void convert(const struct ctx *c, uint64_t *const *src, const uint64_t *consts, int sources,
                    uint64_t t, uint64_t *dst)
{
  for (uint64_t w = 0; w < c->n; w++) {
    u128 sum = 0;
    for (int s = 0; s < sources; s++)
      sum += (u128)src[s][w] * consts[s];
    dst[w] = (uint64_t)(sum % t);
  }
}

static void compute(struct ctx *c)
{
  struct job *j = c->j;
  uint64_t n = c->n;
  int l = c->l, k = c->k, lk = c->l + c->k, dnum = c->dnum;
  size_t limb_bytes = sizeof(uint64_t) * n;
  uint64_t *d = (uint64_t *)checked_alloc(limb_bytes * (size_t)l);
  uint64_t *y = (uint64_t *)checked_alloc(limb_bytes * (size_t)l);
  uint64_t *acc = (uint64_t *)checked_alloc(limb_bytes * 2 * (size_t)lk);
  uint64_t *w = (uint64_t *)checked_alloc(limb_bytes * 2 * (size_t)k);
  uint64_t *tmp = (uint64_t *)checked_alloc(limb_bytes);
  uint64_t *raised = (uint64_t *)checked_alloc(limb_bytes);
  uint64_t *key = (uint64_t *)checked_alloc(limb_bytes * 2);
  uint64_t *z = (uint64_t *)checked_alloc(limb_bytes * 2);
  u128 *sum = (u128 *)checked_alloc(sizeof(u128) * n * 2);
  uint64_t *src[FRS_KS_M_L_TOP];
  uint64_t consts[MAX_LIMBS];

  /* step 1: Y, then the conversions of each digit to the P limbs */
  for (int jd = 0; jd < dnum && !c->failed; jd++) {
    int lo = digit_lo(c, jd), cnt = digit_cnt(c, jd);
    for (int i = lo; i < lo + cnt && !c->failed; i++) {
      uint64_t q = c->mod[i];
      int limb;
      uint64_t scale = frs_ks_m_invmod(d_hat(c, jd, i, q), q);
      read_checked(c, j->in + 8 * n * (uint64_t)i, d + n * (uint64_t)i, q, FRS_KS_M_AREA_INPUT, i,
                   1);
      memcpy(tmp, d + n * (uint64_t)i, limb_bytes);
      frs_ks_m_intt(tmp, c->log_n, q, c->psi[i]);
      for (uint64_t x = 0; x < n; x++)
        tmp[x] = frs_ks_m_mulmod(tmp[x], scale, q);
      limb = frs_ks_m_scr_limb(l, k, c->alpha, FRS_KS_M_SCR_Y, jd, i);
      scratch_write(c, limb, tmp);
      scratch_read(c, limb, y + n * (uint64_t)i, q, 1);
    }
    for (int kk = 0; kk < k && !c->failed; kk++) {
      uint64_t t = c->mod[l + kk];
      for (int s = 0; s < cnt; s++) {
        src[s] = y + n * (uint64_t)(lo + s);
        consts[s] = d_hat(c, jd, lo + s, t);
      }
      convert(c, src, consts, cnt, t, tmp);
      scratch_write(c, frs_ks_m_scr_limb(l, k, c->alpha, FRS_KS_M_SCR_EP, jd, kk), tmp);
    }
  }

  /* step 2: the Q conversions beside it, then every P target */
  for (int jd = 0; jd < dnum && !c->failed; jd++) {
    int lo = digit_lo(c, jd), cnt = digit_cnt(c, jd);
    for (int t = 0; t < l; t++) {
      if (t >= lo && t < lo + cnt)
        continue;
      for (int s = 0; s < cnt; s++) {
        src[s] = y + n * (uint64_t)(lo + s);
        consts[s] = d_hat(c, jd, lo + s, c->mod[t]);
      }
      convert(c, src, consts, cnt, c->mod[t], tmp);
      scratch_write(c, frs_ks_m_scr_limb(l, k, c->alpha, FRS_KS_M_SCR_EQ, jd, t), tmp);
    }
  }
  for (int kk = 0; kk < k && !c->failed; kk++) {
    int t = l + kk;
    uint64_t p = c->mod[t];
    uint64_t scale;
    memset(sum, 0, sizeof(u128) * n * 2);
    for (int jd = 0; jd < dnum && !c->failed; jd++) {
      int limb = frs_ks_m_scr_limb(l, k, c->alpha, FRS_KS_M_SCR_EP, jd, kk);
      scratch_read(c, limb, raised, p, 2);
      frs_ks_m_ntt(raised, c->log_n, p, c->psi[t]);
      for (int part = 0; part < 2 && !c->failed; part++) {
        uint64_t number = key_limb_number(c, jd, part, t);
        read_checked(c, j->key + 8 * n * number, key + n * (uint64_t)part, p, FRS_KS_M_AREA_KEY,
                     (int)number, 2);
        for (uint64_t x = 0; x < n; x++)
          sum[n * (uint64_t)part + x] += (u128)raised[x] * key[n * (uint64_t)part + x];
      }
    }
    scale = frs_ks_m_invmod(p_hat(c, kk, p), p);
    for (int part = 0; part < 2 && !c->failed; part++) {
      uint64_t *a = acc + n * (uint64_t)(2 * t + part);
      uint64_t *wc = w + n * (uint64_t)(2 * kk + part);
      int limb = frs_ks_m_scr_limb(l, k, c->alpha, FRS_KS_M_SCR_W, part, kk);
      for (uint64_t x = 0; x < n; x++)
        a[x] = (uint64_t)(sum[n * (uint64_t)part + x] % p);
      memcpy(tmp, a, limb_bytes);
      frs_ks_m_intt(tmp, c->log_n, p, c->psi[t]);
      for (uint64_t x = 0; x < n; x++)
        tmp[x] = frs_ks_m_mulmod(tmp[x], scale, p);
      scratch_write(c, limb, tmp);
      memcpy(wc, tmp, limb_bytes);
    }
  }

  /* step 3: Z from W, read back */
  for (int part = 0; part < 2 && !c->failed; part++) {
    for (int kk = 0; kk < k && !c->failed; kk++) {
      int limb = frs_ks_m_scr_limb(l, k, c->alpha, FRS_KS_M_SCR_W, part, kk);
      uint64_t *wc = w + n * (uint64_t)(2 * kk + part);
      scratch_read(c, limb, wc, c->mod[l + kk], 3);
    }
    for (int i = 0; i < l && !c->failed; i++) {
      for (int kk = 0; kk < k; kk++) {
        src[kk] = w + n * (uint64_t)(2 * kk + part);
        consts[kk] = p_hat(c, kk, c->mod[i]);
      }
      convert(c, src, consts, k, c->mod[i], tmp);
      scratch_write(c, frs_ks_m_scr_limb(l, k, c->alpha, FRS_KS_M_SCR_Z, part, i), tmp);
    }
  }

  /* step 4: every Q target, then the combine */
  for (int i = 0; i < l && !c->failed; i++) {
    uint64_t q = c->mod[i];
    uint64_t p_inv = frs_ks_m_invmod(p_all(c, q), q);
    int own = i / c->alpha;
    memset(sum, 0, sizeof(u128) * n * 2);
    for (int jd = 0; jd < dnum && !c->failed; jd++) {
      if (jd == own) {
        memcpy(raised, d + n * (uint64_t)i, limb_bytes);
      } else {
        int limb = frs_ks_m_scr_limb(l, k, c->alpha, FRS_KS_M_SCR_EQ, jd, i);
        scratch_read(c, limb, raised, q, 4);
        frs_ks_m_ntt(raised, c->log_n, q, c->psi[i]);
      }
      for (int part = 0; part < 2 && !c->failed; part++) {
        uint64_t number = key_limb_number(c, jd, part, i);
        read_checked(c, j->key + 8 * n * number, key + n * (uint64_t)part, q, FRS_KS_M_AREA_KEY,
                     (int)number, 4);
        for (uint64_t x = 0; x < n; x++)
          sum[n * (uint64_t)part + x] += (u128)raised[x] * key[n * (uint64_t)part + x];
      }
    }
    for (int part = 0; part < 2 && !c->failed; part++) {
      int limb = frs_ks_m_scr_limb(l, k, c->alpha, FRS_KS_M_SCR_Z, part, i);
      uint64_t *u = j->out_words + n * (uint64_t)(part * l + i);
      scratch_read(c, limb, z + n * (uint64_t)part, q, 4);
      memcpy(tmp, z + n * (uint64_t)part, limb_bytes);
      frs_ks_m_ntt(tmp, c->log_n, q, c->psi[i]);
      for (uint64_t x = 0; x < n; x++) {
        uint64_t a = (uint64_t)(sum[n * (uint64_t)part + x] % q);
        u[x] = frs_ks_m_mulmod(submod(a, tmp[x], q), p_inv, q);
      }
    }
  }

  free(d);
  free(y);
  free(acc);
  free(w);
  free(tmp);
  free(raised);
  free(key);
  free(z);
  free(sum);
}

/* Expected completion and images. d is read from memory, or is output limbs
   source_limb onward of source_job's expected output when source_job is not
   negative. */
int frs_ks_m_job_run(int handle, int source_job, int source_limb)
{
  struct job *j = get_job(handle);
  struct job *from = NULL;
  struct ctx c;
  int used[MAX_LIMBS];
  int uses;

  if (!j)
    return -1;
  if (source_job >= 0) {
    from = get_job(source_job);
    if (!from || !from->out_words || from->status != FRS_KS_M_OK) {
      model_fail("chained job has no expected output");
      return -1;
    }
  }
  drop_images(j);
  j->ran = 1;
  set_result(j, FRS_KS_M_OK, 0, 0, 0, 0);

  if (frs_ks_m_job_validate(handle)) {
    set_result(j, FRS_KS_M_BAD_JOB, 0, 0, 0, 0);
    return j->status;
  }

  memset(&c, 0, sizeof c);
  c.j = j;
  c.log_n = j->log_n;
  c.l = j->l;
  c.k = j->k;
  c.kl = j->kl;
  c.alpha = j->alpha;
  c.dnum = frs_ks_m_dnum(j->l, j->alpha);
  c.n = 1ull << j->log_n;
  j->n = c.n;
  j->dnum = c.dnum;
  j->scr_limbs = frs_ks_m_scr_limbs(j->l, j->k, j->alpha);

  /* parameter entries: Q limbs 0 to L-1, P limbs at KL onward */
  uses = 0;
  for (int i = 0; i < j->l; i++)
    used[uses++] = i;
  for (int kk = 0; kk < j->k; kk++)
    used[uses++] = j->kl + kk;
  for (int u = 0; u < uses; u++) {
    c.entry[u] = used[u];
    c.mod[u] = frs_ks_mem_rd64(j->prm + 16 * (uint64_t)used[u]);
    c.psi[u] = frs_ks_mem_rd64(j->prm + 16 * (uint64_t)used[u] + 8);
    j->modulus[u] = c.mod[u];
    j->psi[u] = c.psi[u];
  }

  /* group 1: lowest failing entry, its lowest check */
  for (int u = 0; u < uses; u++) {
    int check = entry_check(c.mod[u], c.psi[u], j->log_n);
    if (check) {
      set_result(j, FRS_KS_M_PARAM, c.entry[u], 0, check, 0);
      return j->status;
    }
  }

  /* group 2: lowest entry equal to an earlier one */
  for (int b = 0; b < uses; b++)
    for (int a = 0; a < b; a++)
      if (c.mod[a] == c.mod[b]) {
        set_result(j, FRS_KS_M_PARAM, c.entry[b], 0, FRS_KS_M_CHK_DISTINCT, 0);
        return j->status;
      }

  /* group 3: lowest entry with a failing multiply-back */
  {
    int lowest = -1;
    for (int i = 0; i < c.l && lowest < 0; i++) {
      uint64_t q = c.mod[i];
      if (fermat_fails(d_hat(&c, i / c.alpha, i, q), q) || fermat_fails(p_all(&c, q), q))
        lowest = c.entry[i];
    }
    for (int kk = 0; kk < c.k && lowest < 0; kk++) {
      uint64_t p = c.mod[c.l + kk];
      if (fermat_fails(p_hat(&c, kk, p), p))
        lowest = c.entry[c.l + kk];
    }
    if (lowest >= 0) {
      set_result(j, FRS_KS_M_PARAM, lowest, 0, FRS_KS_M_CHK_INVERSE, 0);
      return j->status;
    }
  }

  j->out_words = (uint64_t *)checked_alloc(sizeof(uint64_t) * c.n * 2 * (uint64_t)c.l);
  j->scr_words = (uint64_t *)checked_alloc(sizeof(uint64_t) * c.n * (uint64_t)j->scr_limbs);
  if (from) {
    if (from->n != c.n || source_limb < 0 || source_limb + c.l > 2 * from->l) {
      model_fail("chained job does not fit its source");
      return -1;
    }
    c.source = from->out_words + c.n * (uint64_t)source_limb;
  }
  compute(&c);
  return j->status;
}

int frs_ks_m_job_status(int handle)
{
  struct job *j = get_job(handle);
  return j ? j->status : -1;
}

int frs_ks_m_job_limb(int handle)
{
  struct job *j = get_job(handle);
  return j ? j->limb : -1;
}

int frs_ks_m_job_step(int handle)
{
  struct job *j = get_job(handle);
  return j ? j->step : -1;
}

int frs_ks_m_job_check(int handle)
{
  struct job *j = get_job(handle);
  return j ? j->check : -1;
}

int frs_ks_m_job_area(int handle)
{
  struct job *j = get_job(handle);
  return j ? j->area : -1;
}

/* modulus of a used entry as read by the job: Q limb i, or 24 + k for p_k */
uint64_t frs_ks_m_job_modulus(int handle, int limb_id)
{
  struct job *j = get_job(handle);
  int u;
  if (!j || !j->ran)
    return 0;
  u = limb_id < FRS_KS_M_L_TOP ? limb_id : j->l + (limb_id - FRS_KS_M_L_TOP);
  if (limb_id < 0 || (limb_id < FRS_KS_M_L_TOP && limb_id >= j->l) ||
      (limb_id >= FRS_KS_M_L_TOP && limb_id - FRS_KS_M_L_TOP >= j->k))
    return 0;
  return j->modulus[u];
}

uint64_t frs_ks_m_job_out_word(int handle, int limb, int k)
{
  struct job *j = get_job(handle);
  if (!j || !j->out_words || limb < 0 || limb >= 2 * j->l || k < 0 || (uint64_t)k >= j->n)
    return ~0ull;
  return j->out_words[j->n * (uint64_t)limb + (uint64_t)k];
}

uint64_t frs_ks_m_job_scr_word(int handle, int limb, int k)
{
  struct job *j = get_job(handle);
  if (!j || !j->scr_words || limb < 0 || limb >= j->scr_limbs || k < 0 || (uint64_t)k >= j->n)
    return ~0ull;
  return j->scr_words[j->n * (uint64_t)limb + (uint64_t)k];
}

static void scr_name(const struct job *j, int limb, char *buf, size_t size)
{
  int digit, target;
  int kind = frs_ks_m_scr_kind(j->l, j->k, j->alpha, limb, &digit, &target);
  switch (kind) {
  case FRS_KS_M_SCR_Y:
    snprintf(buf, size, "Y_%d", target);
    break;
  case FRS_KS_M_SCR_EP:
    snprintf(buf, size, "E_(%d,p_%d)", digit, target);
    break;
  case FRS_KS_M_SCR_EQ:
    snprintf(buf, size, "E_(%d,q_%d)", digit, target);
    break;
  case FRS_KS_M_SCR_W:
    snprintf(buf, size, "W_(%d,%d)", digit, target);
    break;
  case FRS_KS_M_SCR_Z:
    snprintf(buf, size, "Z_(%d,%d)", digit, target);
    break;
  default:
    snprintf(buf, size, "limb %d", limb);
    break;
  }
}

/* Mismatching words of one image. With partial set, a word may also still
   hold its marker, as after a job that stopped. */
static int compare_limbs(const struct job *j, uint64_t base, const uint64_t *want, int limbs,
                         int partial, int reports, int is_scratch)
{
  int bad = 0;
  for (int limb = 0; limb < limbs; limb++) {
    int limb_bad = 0;
    uint64_t first = 0, got_first = 0, want_first = 0;
    for (uint64_t w = 0; w < j->n; w++) {
      uint64_t addr = base + 8 * (j->n * (uint64_t)limb + w);
      uint64_t got = frs_ks_mem_rd64(addr);
      uint64_t expect = want[j->n * (uint64_t)limb + w];
      if (got == expect || (partial && got == frs_ks_m_marker(addr)))
        continue;
      if (!limb_bad) {
        first = w;
        got_first = got;
        want_first = expect;
      }
      limb_bad++;
    }
    if (limb_bad && reports > 0) {
      char name[48];
      if (is_scratch)
        scr_name(j, limb, name, sizeof name);
      else
        snprintf(name, sizeof name, "u%d_%d", limb / j->l, limb % j->l);
      printf("  tag %04x %s %s (limb %d): %d words wrong, first word %llu got %llx expected %llx\n",
             j->tag, is_scratch ? "scratch" : "output", name, limb, limb_bad,
             (unsigned long long)first, (unsigned long long)got_first,
             (unsigned long long)want_first);
      reports--;
    }
    bad += limb_bad;
  }
  fflush(stdout);
  return bad;
}

int frs_ks_m_job_check_out(int handle, int partial, int reports)
{
  struct job *j = get_job(handle);
  if (!j || !j->out_words) {
    model_fail("no expected output to check");
    return -1;
  }
  return compare_limbs(j, j->out, j->out_words, 2 * j->l, partial, reports, 0);
}

int frs_ks_m_job_check_scr(int handle, int partial, int reports)
{
  struct job *j = get_job(handle);
  if (!j || !j->scr_words) {
    model_fail("no expected scratch image to check");
    return -1;
  }
  return compare_limbs(j, j->scr, j->scr_words, j->scr_limbs, partial, reports, 1);
}

#ifdef __cplusplus
}
#endif
