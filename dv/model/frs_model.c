#include "frs_model.h"

#include <openssl/bn.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_PARAMS 64
#define MAX_JOBS 64

typedef unsigned __int128 u128;

struct params {
  int log_n;
  int lvl;
  int is_signed;
  uint64_t q[FRS_M_L_MAX];
  uint64_t psi[FRS_M_L_MAX];
};

struct job {
  int log_n;
  int n;
  int lvl;
  int coef;
  int is_signed;
  int words;
  uint64_t q[FRS_M_L_MAX];
  uint64_t psi[FRS_M_L_MAX];
  uint64_t *residue;
  uint64_t *input;
  uint64_t *scratch;
  uint64_t *output;
  uint64_t q_words[FRS_M_WORDS_MAX];
  uint64_t half_words[FRS_M_WORDS_MAX];
  uint64_t wrap[FRS_M_L_MAX];
};

static struct params *param_table[MAX_PARAMS];
static struct job *job_table[MAX_JOBS];
static uint64_t coef_words[FRS_M_WORDS_MAX];

static void model_fail(const char *what)
{
  fprintf(stderr, "frs_model: %s\n", what);
}

/* random numbers */

static uint64_t next_random(uint64_t *state)
{
  uint64_t z = (*state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static uint64_t random_below(uint64_t *state, uint64_t bound)
{
  return bound ? next_random(state) % bound : 0;
}

/* modular arithmetic */

uint64_t frs_m_mulmod(uint64_t a, uint64_t b, uint64_t q)
{
  return (uint64_t)(((u128)a * b) % q);
}

uint64_t frs_m_powmod(uint64_t a, uint64_t e, uint64_t q)
{
  uint64_t result = 1 % q;
  a %= q;
  while (e) {
    if (e & 1)
      result = frs_m_mulmod(result, a, q);
    a = frs_m_mulmod(a, a, q);
    e >>= 1;
  }
  return result;
}

static uint64_t addmod(uint64_t a, uint64_t b, uint64_t q)
{
  uint64_t s = a + b;
  return s >= q ? s - q : s;
}

static uint64_t submod(uint64_t a, uint64_t b, uint64_t q)
{
  return a >= b ? a - b : a + q - b;
}

int frs_m_is_prime(uint64_t n)
{
  static const uint64_t bases[] = {2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37};
  uint64_t d;
  int s = 0;

  if (n < 2)
    return 0;
  for (size_t i = 0; i < sizeof bases / sizeof bases[0]; i++) {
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
  for (size_t i = 0; i < sizeof bases / sizeof bases[0]; i++) {
    uint64_t x = frs_m_powmod(bases[i], d, n);
    int r;
    if (x == 1 || x == n - 1)
      continue;
    for (r = 1; r < s; r++) {
      x = frs_m_mulmod(x, x, n);
      if (x == n - 1)
        break;
    }
    if (r == s)
      return 0;
  }
  return 1;
}

uint64_t frs_m_brv(uint64_t k, int bits)
{
  uint64_t r = 0;
  for (int b = 0; b < bits; b++)
    r |= ((k >> b) & 1) << (bits - 1 - b);
  return r;
}

uint64_t frs_m_find_psi(uint64_t q, int log_n, uint64_t seed)
{
  uint64_t n = 1ull << log_n;
  uint64_t state = seed ^ q;

  if (q < 3 || (q - 1) % (2 * n) != 0)
    return 0;
  for (int tries = 0; tries < 10000; tries++) {
    uint64_t g = 2 + random_below(&state, q - 3);
    uint64_t psi = frs_m_powmod(g, (q - 1) / (2 * n), q);
    if (frs_m_powmod(psi, n, q) == q - 1)
      return psi;
  }
  return 0;
}

/* merged negacyclic transforms */

static uint64_t *power_table(uint64_t root, int log_n, uint64_t q)
{
  uint64_t n = 1ull << log_n;
  uint64_t *pow = (uint64_t *)malloc(n * sizeof *pow);
  uint64_t *table = (uint64_t *)malloc(n * sizeof *table);

  pow[0] = 1 % q;
  for (uint64_t k = 1; k < n; k++)
    pow[k] = frs_m_mulmod(pow[k - 1], root, q);
  for (uint64_t k = 0; k < n; k++)
    table[k] = pow[frs_m_brv(k, log_n)];
  free(pow);
  return table;
}

void frs_m_ntt_fwd(uint64_t *a, int log_n, uint64_t q, uint64_t psi)
{
  uint64_t n = 1ull << log_n;
  uint64_t *table = power_table(psi, log_n, q);
  uint64_t t = n;

  for (uint64_t m = 1; m < n; m <<= 1) {
    t >>= 1;
    for (uint64_t i = 0; i < m; i++) {
      uint64_t j1 = 2 * i * t;
      uint64_t s = table[m + i];
      for (uint64_t j = j1; j < j1 + t; j++) {
        uint64_t u = a[j];
        uint64_t v = frs_m_mulmod(a[j + t], s, q);
        a[j] = addmod(u, v, q);
        a[j + t] = submod(u, v, q);
      }
    }
  }
  free(table);
}

void frs_m_ntt_inv(uint64_t *a, int log_n, uint64_t q, uint64_t psi)
{
  uint64_t n = 1ull << log_n;
  /* exact for any modulus that passes the commit checks, prime or not */
  uint64_t psi_inv = frs_m_powmod(psi, 2 * n - 1, q);
  uint64_t n_inv = q - (q - 1) / n;
  uint64_t *table = power_table(psi_inv, log_n, q);
  uint64_t t = 1;

  for (uint64_t m = n; m > 1; m >>= 1) {
    uint64_t h = m >> 1;
    uint64_t j1 = 0;
    for (uint64_t i = 0; i < h; i++) {
      uint64_t s = table[h + i];
      for (uint64_t j = j1; j < j1 + t; j++) {
        uint64_t u = a[j];
        uint64_t v = a[j + t];
        a[j] = addmod(u, v, q);
        a[j + t] = frs_m_mulmod(submod(u, v, q), s, q);
      }
      j1 += 2 * t;
    }
    t <<= 1;
  }
  for (uint64_t j = 0; j < n; j++)
    a[j] = frs_m_mulmod(a[j], n_inv, q);
  free(table);
}

/* prime generation */

static int taken(const uint64_t *q, int count, uint64_t value)
{
  for (int i = 0; i < count; i++)
    if (q[i] == value)
      return 1;
  return 0;
}

/* Search k * 2N + 1 below 2^bits, starting at a random k and walking down
 * (near the top) or up, wrapping once. Returns 0 when no prime is left. */
static uint64_t find_prime(uint64_t *state, int log_n, int bits, int near_top,
                           const uint64_t *q, int count)
{
  uint64_t step = 2ull << log_n;
  uint64_t k_low = ((1ull << (bits - 1)) + step - 1) / step;
  uint64_t k_high = ((1ull << bits) - 2) / step;
  uint64_t span;
  uint64_t k;

  if (k_low < 2)
    k_low = 2;
  if (k_high < k_low)
    return 0;
  span = k_high - k_low + 1;
  if (near_top)
    k = k_high - random_below(state, span < 4096 ? span : 4096);
  else
    k = k_low + random_below(state, span);
  for (uint64_t tries = 0; tries < span; tries++) {
    uint64_t candidate = k * step + 1;
    if (frs_m_is_prime(candidate) && !taken(q, count, candidate))
      return candidate;
    if (near_top)
      k = k == k_low ? k_high : k - 1;
    else
      k = k == k_high ? k_low : k + 1;
  }
  return 0;
}

static struct params *get_params(int handle)
{
  if (handle < 0 || handle >= MAX_PARAMS || !param_table[handle]) {
    model_fail("bad parameter handle");
    return NULL;
  }
  return param_table[handle];
}

static int new_params_slot(void)
{
  for (int h = 0; h < MAX_PARAMS; h++)
    if (!param_table[h]) {
      param_table[h] = (struct params *)calloc(1, sizeof(struct params));
      return h;
    }
  model_fail("parameter table full");
  return -1;
}

int frs_m_params_new(int log_n, int lvl, int is_signed, int sizes, int seed)
{
  uint64_t state = 0x46525343ull * 0x10001ull + (uint64_t)(uint32_t)seed;
  int small_bits = log_n + 6;
  int handle;
  struct params *p;

  if (log_n < FRS_M_LOG_N_MIN || log_n > FRS_M_LOG_N_MAX || lvl < 1 || lvl > FRS_M_L_MAX) {
    model_fail("parameter set out of range");
    return -1;
  }
  handle = new_params_slot();
  if (handle < 0)
    return -1;
  p = param_table[handle];
  p->log_n = log_n;
  p->lvl = lvl;
  p->is_signed = is_signed;
  if (small_bits > 36)
    small_bits = 36;

  for (int i = 0; i < lvl; i++) {
    int bits;
    int near_top;
    uint64_t q = 0;
    switch (sizes) {
    case FRS_M_SIZES_LARGE:
      bits = 36;
      near_top = 1;
      break;
    case FRS_M_SIZES_SMALL:
      bits = small_bits + (int)random_below(&state, 6);
      near_top = 0;
      break;
    default:
      if (i == 0) {
        bits = 36;
        near_top = 1;
      } else if (i == 1) {
        bits = small_bits;
        near_top = 0;
      } else {
        bits = small_bits + (int)random_below(&state, (uint64_t)(37 - small_bits));
        near_top = random_below(&state, 4) == 0;
      }
      break;
    }
    if (bits > 36)
      bits = 36;
    while (!q && bits <= 36) {
      q = find_prime(&state, log_n, bits, near_top, p->q, i);
      bits++;
    }
    if (!q) {
      model_fail("no prime left for the parameter set");
      frs_m_params_free(handle);
      return -1;
    }
    p->q[i] = q;
    p->psi[i] = frs_m_find_psi(q, log_n, next_random(&state));
  }
  return handle;
}

/* a prime that is 1 mod 2N in [low, high], from a random start, or 0 */
static uint64_t prime_between(uint64_t *state, int log_n, uint64_t low, uint64_t high,
                              const uint64_t *q, int count)
{
  uint64_t step = 2ull << log_n;
  uint64_t k_low = (low + step - 2) / step;
  uint64_t k_high = high >= 1 ? (high - 1) / step : 0;
  uint64_t span;
  uint64_t k;

  if (k_low < 2)
    k_low = 2;
  if (k_high < k_low)
    return 0;
  span = k_high - k_low + 1;
  k = k_low + random_below(state, span);
  for (uint64_t tries = 0; tries < span && tries < 2000000; tries++) {
    uint64_t candidate = k * step + 1;
    if (frs_m_is_prime(candidate) && !taken(q, count, candidate))
      return candidate;
    k = k == k_high ? k_low : k + 1;
  }
  return 0;
}

/* A parameter set whose Q_L has exactly total_bits bits, to place the top of
 * the output on a word boundary or just past it. The last prime is fitted to
 * the product of the others. */
int frs_m_params_new_bits(int log_n, int lvl, int is_signed, int total_bits, int seed)
{
  uint64_t state = 0xB175ull * 0x100000001ull + (uint64_t)(uint32_t)seed;
  int min_bits = log_n + 6;
  BN_CTX *ctx;
  BIGNUM *product;
  BIGNUM *bound;
  int handle;
  struct params *p;

  if (log_n < 10 || log_n > FRS_M_LOG_N_MAX || lvl < 1 || lvl > FRS_M_L_MAX ||
      total_bits < min_bits || total_bits > 36 * lvl)
    return -1;
  handle = new_params_slot();
  if (handle < 0)
    return -1;
  p = param_table[handle];
  p->log_n = log_n;
  p->lvl = lvl;
  p->is_signed = is_signed;
  ctx = BN_CTX_new();
  product = BN_new();
  bound = BN_new();

  for (int attempt = 0; attempt < 200; attempt++) {
    int remaining = total_bits;
    uint64_t low, high, last;
    int ok = 1;

    BN_one(product);
    for (int i = 0; i < lvl - 1 && ok; i++) {
      int share = remaining / (lvl - i);
      int bits = share - 1 + (int)random_below(&state, 3);
      if (bits > 36)
        bits = 36;
      if (bits < min_bits)
        bits = min_bits;
      p->q[i] = find_prime(&state, log_n, bits, share >= 35, p->q, i);
      ok = p->q[i] != 0;
      BN_mul_word(product, p->q[i]);
      remaining = total_bits - BN_num_bits(product);
    }
    if (!ok)
      continue;

    /* last q in [ceil(2^(T-1) / P), floor((2^T - 1) / P)] */
    BN_zero(bound);
    BN_set_bit(bound, total_bits - 1);
    BN_add(bound, bound, product);
    BN_sub_word(bound, 1);
    BN_div(bound, NULL, bound, product, ctx);
    if (BN_num_bits(bound) > 36)
      continue;
    low = BN_get_word(bound);
    BN_zero(bound);
    BN_set_bit(bound, total_bits);
    BN_sub_word(bound, 1);
    BN_div(bound, NULL, bound, product, ctx);
    high = BN_num_bits(bound) > 36 ? (1ull << 36) - 1 : BN_get_word(bound);
    if (high > (1ull << 36) - 1)
      high = (1ull << 36) - 1;
    last = prime_between(&state, log_n, low, high, p->q, lvl - 1);
    if (!last)
      continue;
    p->q[lvl - 1] = last;
    BN_mul_word(product, last);
    if (BN_num_bits(product) != total_bits)
      continue;
    for (int i = 0; i < lvl; i++)
      p->psi[i] = frs_m_find_psi(p->q[i], log_n, next_random(&state));
    BN_free(product);
    BN_free(bound);
    BN_CTX_free(ctx);
    return handle;
  }
  BN_free(product);
  BN_free(bound);
  BN_CTX_free(ctx);
  frs_m_params_free(handle);
  model_fail("no parameter set with that bit length");
  return -1;
}

int frs_m_params_copy(int params)
{
  struct params *src = get_params(params);
  int handle;

  if (!src)
    return -1;
  handle = new_params_slot();
  if (handle >= 0)
    *param_table[handle] = *src;
  return handle;
}

void frs_m_params_free(int params)
{
  if (params >= 0 && params < MAX_PARAMS) {
    free(param_table[params]);
    param_table[params] = NULL;
  }
}

void frs_m_params_set_cfg(int params, int log_n, int lvl, int is_signed)
{
  struct params *p = get_params(params);
  if (p) {
    p->log_n = log_n;
    p->lvl = lvl;
    p->is_signed = is_signed;
  }
}

void frs_m_params_set_limb(int params, int limb, uint64_t q, uint64_t psi)
{
  struct params *p = get_params(params);
  if (p && limb >= 0 && limb < FRS_M_L_MAX) {
    p->q[limb] = q;
    p->psi[limb] = psi;
  }
}

int frs_m_params_log_n(int params)
{
  struct params *p = get_params(params);
  return p ? p->log_n : -1;
}

int frs_m_params_lvl(int params)
{
  struct params *p = get_params(params);
  return p ? p->lvl : -1;
}

int frs_m_params_signed(int params)
{
  struct params *p = get_params(params);
  return p ? p->is_signed : -1;
}

uint64_t frs_m_params_q(int params, int limb)
{
  struct params *p = get_params(params);
  return p && limb >= 0 && limb < FRS_M_L_MAX ? p->q[limb] : 0;
}

uint64_t frs_m_params_psi(int params, int limb)
{
  struct params *p = get_params(params);
  return p && limb >= 0 && limb < FRS_M_L_MAX ? p->psi[limb] : 0;
}

static int inverse_ok(uint64_t x, uint64_t q)
{
  uint64_t inv = frs_m_powmod(x, q - 2, q);
  return frs_m_mulmod(inv, x, q) == 1;
}

/* Sets a limb to a composite modulus p1 p2, with both primes 1 mod 2N, and a
 * psi whose N-th power is -1. Only the pair inverses of a limb above 0 can
 * reject it. */
int frs_m_params_set_composite(int params, int limb)
{
  struct params *p = get_params(params);
  uint64_t step;
  uint64_t n;

  if (!p || limb < 0 || limb >= FRS_M_L_MAX)
    return -1;
  n = 1ull << p->log_n;
  step = 2 * n;
  for (uint64_t k1 = 2; (k1 * step + 1) * (k1 * step + 1) < (1ull << 36); k1++) {
    uint64_t p1 = k1 * step + 1;
    if (!frs_m_is_prime(p1))
      continue;
    for (uint64_t k2 = k1 + 1; p1 * (k2 * step + 1) < (1ull << 36); k2++) {
      uint64_t p2 = k2 * step + 1;
      uint64_t q = p1 * p2;
      uint64_t psi1, psi2, psi;
      if (!frs_m_is_prime(p2) || taken(p->q, p->lvl, q))
        continue;
      psi1 = frs_m_find_psi(p1, p->log_n, 1);
      psi2 = frs_m_find_psi(p2, p->log_n, 2);
      psi = psi1 + p1 * frs_m_mulmod(submod(psi2, psi1 % p2, p2),
                                     frs_m_powmod(p1 % p2, p2 - 2, p2), p2);
      if (frs_m_powmod(psi, n, q) == q - 1) {
        p->q[limb] = q;
        p->psi[limb] = psi;
        return 0;
      }
    }
  }
  return -1;
}

/* commit checks */

/* psi_i^-1 and N^-1 are exact once checks 3 to 5 pass, so only the pair
 * inverses q_j^(q_i - 2) mod q_i, j < i, can fail the multiply-back. */
int frs_m_commit_check(int params, int log_n_max, int l_max, int *limb)
{
  struct params *p = get_params(params);
  uint64_t two_n;

  *limb = 0;
  if (!p)
    return -1;
  if (p->log_n < 10 || p->log_n > log_n_max)
    return 1;
  if (p->lvl < 1 || p->lvl > l_max)
    return 2;
  two_n = 2ull << p->log_n;

  for (int i = 0; i < p->lvl; i++) {
    uint64_t q = p->q[i];
    uint64_t psi = p->psi[i];
    int code = 0;
    *limb = i;
    if (q >= (1ull << 36) || q <= two_n)
      code = 3;
    else if (q % two_n != 1)
      code = 4;
    else if (psi >= q || frs_m_powmod(psi, two_n / 2, q) != q - 1)
      code = 5;
    else if (taken(p->q, i, q))
      code = 6;
    else {
      int ok = 1;
      for (int j = 0; j < i && ok; j++)
        ok = inverse_ok(p->q[j] % q, q);
      if (!ok)
        code = 7;
    }
    if (code)
      return code;
  }
  *limb = 0;
  return 0;
}

/* crt by the direct sum */

static int words_of(const BIGNUM *x, int words, uint64_t *out)
{
  unsigned char bytes[8 * FRS_M_WORDS_MAX];

  if (BN_bn2lebinpad(x, bytes, 8 * words) < 0)
    return -1;
  for (int w = 0; w < words; w++) {
    uint64_t v = 0;
    for (int b = 7; b >= 0; b--)
      v = (v << 8) | bytes[8 * w + b];
    out[w] = v;
  }
  return 0;
}

struct crt_basis {
  int lvl;
  int words;
  BIGNUM *q_product;
  BIGNUM *half;
  BIGNUM *wrap;
  BIGNUM *weight[FRS_M_L_MAX];
};

static void crt_basis_free(struct crt_basis *basis)
{
  BN_free(basis->q_product);
  BN_free(basis->half);
  BN_free(basis->wrap);
  for (int i = 0; i < basis->lvl; i++)
    BN_free(basis->weight[i]);
}

static int crt_basis_init(struct crt_basis *basis, int lvl, const uint64_t *q, BN_CTX *ctx)
{
  BIGNUM *cofactor = BN_new();
  BIGNUM *modulus = BN_new();
  BIGNUM *inverse = BN_new();
  int status = 0;

  memset(basis, 0, sizeof *basis);
  basis->lvl = lvl;
  basis->q_product = BN_new();
  basis->half = BN_new();
  basis->wrap = BN_new();
  BN_one(basis->q_product);
  for (int i = 0; i < lvl; i++)
    BN_mul_word(basis->q_product, q[i]);
  basis->words = (BN_num_bits(basis->q_product) + 63) / 64;
  if (basis->words > FRS_M_WORDS_MAX)
    status = -1;

  /* half = (Q + 1) / 2, wrap = 2^(64 W) */
  BN_add(basis->half, basis->q_product, BN_value_one());
  BN_rshift1(basis->half, basis->half);
  BN_one(basis->wrap);
  BN_lshift(basis->wrap, basis->wrap, 64 * basis->words);

  /* weight_i = (Q / q_i) * ((Q / q_i)^-1 mod q_i) mod Q */
  for (int i = 0; i < lvl && status == 0; i++) {
    basis->weight[i] = BN_new();
    BN_set_word(modulus, q[i]);
    BN_div(cofactor, NULL, basis->q_product, modulus, ctx);
    if (!BN_mod_inverse(inverse, cofactor, modulus, ctx)) {
      status = -1;
      break;
    }
    BN_mod_mul(basis->weight[i], cofactor, inverse, basis->q_product, ctx);
  }
  BN_free(cofactor);
  BN_free(modulus);
  BN_free(inverse);
  return status;
}

static int crt_one(const struct crt_basis *basis, const uint64_t *x, int stride, int is_signed,
                   uint64_t *words, BN_CTX *ctx)
{
  BIGNUM *sum;
  BIGNUM *term;
  int status;

  BN_CTX_start(ctx);
  sum = BN_CTX_get(ctx);
  term = BN_CTX_get(ctx);
  BN_zero(sum);
  for (int i = 0; i < basis->lvl; i++) {
    BN_copy(term, basis->weight[i]);
    BN_mul_word(term, x[(size_t)i * stride]);
    BN_add(sum, sum, term);
  }
  BN_nnmod(sum, sum, basis->q_product, ctx);
  if (is_signed && BN_cmp(sum, basis->half) >= 0) {
    BN_sub(term, basis->q_product, sum);
    BN_sub(sum, basis->wrap, term);
  }
  status = words_of(sum, basis->words, words);
  BN_CTX_end(ctx);
  return status;
}

int frs_m_crt(int lvl, const uint64_t *q, const uint64_t *x, int is_signed, uint64_t *words)
{
  struct crt_basis basis;
  BN_CTX *ctx = BN_CTX_new();
  int status;

  status = crt_basis_init(&basis, lvl, q, ctx);
  if (status == 0)
    status = crt_one(&basis, x, 1, is_signed, words, ctx);
  crt_basis_free(&basis);
  BN_CTX_free(ctx);
  return status ? -1 : basis.words;
}

/* jobs */

static struct job *get_job(int handle)
{
  if (handle < 0 || handle >= MAX_JOBS || !job_table[handle]) {
    model_fail("bad job handle");
    return NULL;
  }
  return job_table[handle];
}

static void residues_of(const BIGNUM *x, struct job *j, int k)
{
  for (int i = 0; i < j->lvl; i++)
    j->residue[(size_t)i * j->n + k] = BN_mod_word(x, j->q[i]);
}

static void fill_pattern(struct job *j, const struct crt_basis *basis, int pattern, uint64_t *state,
                         BN_CTX *ctx)
{
  BIGNUM *x = BN_CTX_get(ctx);
  BIGNUM *limit = BN_CTX_get(ctx);
  size_t n = (size_t)j->n;

  for (size_t k = 0; k < n; k++) {
    switch (pattern) {
    case FRS_M_PAT_MINUS_ONE:
      for (int i = 0; i < j->lvl; i++)
        j->residue[i * n + k] = j->q[i] - 1;
      break;

    case FRS_M_PAT_EXTREME:
      /* (Q-1)/2, (Q+1)/2, Q-1, 0, 1, (Q-3)/2, (Q+3)/2, then one random value */
      switch (k % 8) {
      case 0:
        BN_sub(x, basis->half, BN_value_one());
        break;
      case 1:
        BN_copy(x, basis->half);
        break;
      case 2:
        BN_sub(x, basis->q_product, BN_value_one());
        break;
      case 3:
        BN_zero(x);
        break;
      case 4:
        BN_one(x);
        break;
      case 5:
        BN_sub(x, basis->half, BN_value_one());
        BN_sub_word(x, 1);
        break;
      case 6:
        BN_copy(x, basis->half);
        BN_add_word(x, 1);
        break;
      default:
        BN_zero(x);
        for (int i = 0; i < j->words; i++) {
          BN_lshift(x, x, 64);
          BN_add_word(x, next_random(state));
        }
        BN_nnmod(x, x, basis->q_product, ctx);
        break;
      }
      BN_nnmod(x, x, basis->q_product, ctx);
      residues_of(x, j, (int)k);
      break;

    case FRS_M_PAT_LANES:
      /* The class steps by 1 per coefficient, by 5 per group of 16 and by 7
       * per tile of 256, so no two coefficients of a beat, of a lane group or
       * at one offset of nearby tiles share a class. */
      switch ((k + 5 * (k >> 4) + 7 * (k >> 8)) % 16) {
      case 0:
        BN_sub(x, basis->q_product, BN_value_one());
        break;
      case 1:
        BN_sub(x, basis->half, BN_value_one());
        break;
      case 2:
        BN_zero(x);
        break;
      case 3:
        BN_copy(x, basis->half);
        break;
      case 4:
        BN_one(x);
        break;
      case 5:
        BN_sub(x, basis->half, BN_value_one());
        BN_sub_word(x, 1);
        break;
      case 6:
        BN_copy(x, basis->half);
        BN_add_word(x, 1);
        break;
      case 7:
        BN_set_word(x, 2);
        break;
      default:
        BN_zero(x);
        for (int i = 0; i < j->words; i++) {
          BN_lshift(x, x, 64);
          BN_add_word(x, next_random(state));
        }
        break;
      }
      BN_nnmod(x, x, basis->q_product, ctx);
      residues_of(x, j, (int)k);
      break;

    case FRS_M_PAT_SMALL:
      /* small magnitudes around zero, as a decrypted plaintext has */
      BN_set_word(x, random_below(state, 2048));
      BN_set_word(limit, 1024);
      BN_sub(x, x, limit);
      BN_nnmod(x, x, basis->q_product, ctx);
      residues_of(x, j, (int)k);
      break;

    default:
      for (int i = 0; i < j->lvl; i++)
        j->residue[i * n + k] = random_below(state, j->q[i]);
      break;
    }
  }
}

static void job_release(struct job *j)
{
  free(j->residue);
  free(j->input);
  free(j->scratch);
  free(j->output);
  free(j);
}

int frs_m_job_new(int params, int lvl, int coef, int pattern, int seed)
{
  struct params *p = get_params(params);
  struct crt_basis basis;
  uint64_t state = 0x5EEDull * 0x100000001ull + (uint64_t)(uint32_t)seed;
  BN_CTX *ctx;
  struct job *j;
  size_t n;
  int handle = -1;
  int status = 0;

  if (!p)
    return -1;
  if (lvl < 1 || lvl > FRS_M_L_MAX || p->log_n < FRS_M_LOG_N_MIN || p->log_n > FRS_M_LOG_N_MAX) {
    model_fail("job out of range");
    return -1;
  }
  for (int h = 0; h < MAX_JOBS; h++)
    if (!job_table[h]) {
      handle = h;
      break;
    }
  if (handle < 0) {
    model_fail("job table full");
    return -1;
  }

  j = (struct job *)calloc(1, sizeof *j);
  j->log_n = p->log_n;
  j->n = 1 << p->log_n;
  j->lvl = lvl;
  j->coef = coef;
  j->is_signed = p->is_signed;
  memcpy(j->q, p->q, sizeof j->q);
  memcpy(j->psi, p->psi, sizeof j->psi);
  n = (size_t)j->n;
  for (int i = 0; i < lvl; i++)
    if (j->q[i] < 3 || j->q[i] >= (1ull << 36) || j->q[i] % (2 * n) != 1 ||
        frs_m_powmod(j->psi[i], n, j->q[i]) != j->q[i] - 1) {
      model_fail("job on a parameter set that does not pass its commit checks");
      free(j);
      return -1;
    }

  ctx = BN_CTX_new();
  BN_CTX_start(ctx);
  if (crt_basis_init(&basis, lvl, j->q, ctx) != 0) {
    model_fail("moduli have no crt");
    crt_basis_free(&basis);
    BN_CTX_end(ctx);
    BN_CTX_free(ctx);
    free(j);
    return -1;
  }
  j->words = basis.words;
  words_of(basis.q_product, j->words, j->q_words);
  {
    BIGNUM *half_low = BN_CTX_get(ctx);
    BN_sub(half_low, basis.half, BN_value_one());
    words_of(half_low, j->words, j->half_words);
  }
  for (int i = 0; i < lvl; i++)
    j->wrap[i] = BN_mod_word(basis.wrap, j->q[i]);

  j->residue = (uint64_t *)malloc(lvl * n * sizeof(uint64_t));
  j->input = (uint64_t *)malloc(lvl * n * sizeof(uint64_t));
  j->scratch = (uint64_t *)malloc(lvl * n * sizeof(uint64_t));
  j->output = (uint64_t *)malloc(n * j->words * sizeof(uint64_t));
  fill_pattern(j, &basis, pattern, &state, ctx);

  /* input image, then the expected result from the input alone */
  memcpy(j->input, j->residue, lvl * n * sizeof(uint64_t));
  if (!coef)
    for (int i = 0; i < lvl; i++)
      frs_m_ntt_fwd(j->input + i * n, j->log_n, j->q[i], j->psi[i]);
  memcpy(j->scratch, j->input, lvl * n * sizeof(uint64_t));
  if (!coef)
    for (int i = 0; i < lvl; i++)
      frs_m_ntt_inv(j->scratch + i * n, j->log_n, j->q[i], j->psi[i]);
  if (memcmp(j->scratch, j->residue, lvl * n * sizeof(uint64_t)) != 0) {
    model_fail("inverse transform does not undo the forward transform");
    status = -1;
  }
  for (size_t k = 0; k < n && status == 0; k++)
    status = crt_one(&basis, j->scratch + k, j->n, j->is_signed, j->output + k * j->words, ctx);

  crt_basis_free(&basis);
  BN_CTX_end(ctx);
  BN_CTX_free(ctx);
  if (status) {
    job_release(j);
    return -1;
  }
  job_table[handle] = j;
  return handle;
}

void frs_m_job_free(int job)
{
  if (job >= 0 && job < MAX_JOBS && job_table[job]) {
    job_release(job_table[job]);
    job_table[job] = NULL;
  }
}

int frs_m_job_log_n(int job)
{
  struct job *j = get_job(job);
  return j ? j->log_n : -1;
}

int frs_m_job_lvl(int job)
{
  struct job *j = get_job(job);
  return j ? j->lvl : -1;
}

int frs_m_job_words(int job)
{
  struct job *j = get_job(job);
  return j ? j->words : -1;
}

uint64_t frs_m_job_in_word(int job, int limb, int k)
{
  struct job *j = get_job(job);
  if (!j || limb < 0 || limb >= j->lvl || k < 0 || k >= j->n)
    return 0;
  return j->input[(size_t)limb * j->n + k];
}

uint64_t frs_m_job_scr_word(int job, int limb, int k)
{
  struct job *j = get_job(job);
  if (!j || limb < 0 || limb >= j->lvl || k < 0 || k >= j->n)
    return 0;
  return j->scratch[(size_t)limb * j->n + k];
}

uint64_t frs_m_job_out_word(int job, int k, int w)
{
  struct job *j = get_job(job);
  if (!j || k < 0 || k >= j->n || w < 0 || w >= j->words)
    return 0;
  return j->output[(size_t)k * j->words + w];
}

/* independent check of one output coefficient */

void frs_m_coef_put(int w, uint64_t value)
{
  if (w >= 0 && w < FRS_M_WORDS_MAX)
    coef_words[w] = value;
}

static int compare_words(const uint64_t *a, const uint64_t *b, int words)
{
  for (int w = words - 1; w >= 0; w--)
    if (a[w] != b[w])
      return a[w] < b[w] ? -1 : 1;
  return 0;
}

/* Checks the words staged by frs_m_coef_put against the range of the output
 * and against the original residue of every limb. */
int frs_m_check_coef(int job, int k, int *limb)
{
  struct job *j = get_job(job);
  uint64_t magnitude[FRS_M_WORDS_MAX];
  int negative;

  *limb = 0;
  if (!j || k < 0 || k >= j->n)
    return -1;
  negative = j->is_signed && (coef_words[j->words - 1] >> 63);

  if (negative) {
    uint64_t borrow = 1;
    for (int w = 0; w < j->words; w++) {
      uint64_t inverted = ~coef_words[w];
      magnitude[w] = inverted + borrow;
      borrow = borrow && magnitude[w] == 0;
    }
  } else {
    memcpy(magnitude, coef_words, sizeof magnitude);
  }
  if (j->is_signed) {
    if (compare_words(magnitude, j->half_words, j->words) > 0)
      return FRS_M_CHK_RANGE;
  } else if (compare_words(magnitude, j->q_words, j->words) >= 0) {
    return FRS_M_CHK_RANGE;
  }

  for (int i = 0; i < j->lvl; i++) {
    uint64_t q = j->q[i];
    uint64_t r = 0;
    for (int w = j->words - 1; w >= 0; w--)
      r = (uint64_t)((((u128)r << 64) | coef_words[w]) % q);
    if (negative)
      r = submod(r, j->wrap[i], q);
    if (r != j->residue[(size_t)i * j->n + k]) {
      *limb = i;
      return FRS_M_CHK_RESIDUE;
    }
  }
  return FRS_M_CHK_OK;
}
